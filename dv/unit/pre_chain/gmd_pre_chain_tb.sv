// Flat-port harness around the preprocessing chain from the channel port to the state memory.
module gmd_pre_chain_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned WORD_W = state_word_w(NUM_RX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // channel stream
    input  logic [       AXIS_W-1:0] s_axis_chan_tdata,
    input  logic                     s_axis_chan_tvalid,
    output logic                     s_axis_chan_tready,
    input  logic                     s_axis_chan_tlast,
    // job control stand-in
    input  logic                     head_valid,
    input  desc_t                    head_desc,
    input  logic                     start,
    input  logic                     start_bank,
    input  logic [      FLOOR_W-1:0] start_floor,
    input  logic [  ILL_SHIFT_W-1:0] start_ill_shift,
    output logic                     noise_ready,
    output logic                     frame_err,
    input  logic [    2*BANKS-1:0]   bank_state,
    output logic                     retire,
    output logic                     retire_bank,
    output logic                     retire_last,
    output logic                     retire_ill,
    // state memory read port
    input  logic                     rd_req,
    input  logic                     rd_bank,
    input  logic [         SC_W-1:0] rd_sc,
    input  logic                     rd_word,
    output logic                     rd_rsp_valid,
    output logic [       WORD_W-1:0] rd_rsp_data,
    // state writes
    output logic                     wr_valid,
    output logic                     wr_bank,
    output logic [         SC_W-1:0] wr_sc,
    output logic                     wr_word,
    output logic [       WORD_W-1:0] wr_data,
    output logic                     wr_last_sc,
    output logic                     wr_ill,
    // DRSD handshake
    output logic                     order_valid,
    output logic [         SC_W-1:0] order_sc,
    output logic                     chol_valid,
    output logic [              1:0] chol_rot
);

  // INTERFACES
  gmd_pre_ctrl_if ctrl ();
  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();
  gmd_gram_if #(.NUM_STREAMS(NUM_STREAMS)) gram ();
  gmd_order_if order ();
  gmd_chol_if chol ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();
  gmd_bank_if bank ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) state_rd ();

  // CONTROL
  assign ctrl.head_valid      = head_valid;
  assign ctrl.head_desc       = head_desc;
  assign ctrl.start           = start;
  assign ctrl.start_bank      = start_bank;
  assign ctrl.start_floor     = start_floor;
  assign ctrl.start_ill_shift = start_ill_shift;
  assign ctrl.abort           = 1'b0;
  assign noise_ready          = ctrl.noise_ready;
  assign frame_err            = ctrl.frame_err;

  assign bank.state           = bank_state;
  assign bank.squash          = '0;
  assign retire               = bank.retire;
  assign retire_bank          = bank.retire_bank;
  assign retire_last          = bank.retire_last;
  assign retire_ill           = bank.retire_ill;

  assign state_rd.req         = rd_req;
  assign state_rd.bank        = rd_bank;
  assign state_rd.sc          = rd_sc;
  assign state_rd.word        = rd_word;
  assign rd_rsp_valid         = state_rd.rsp_valid;
  assign rd_rsp_data          = state_rd.rsp_data;

  // UNITS
  gmd_chan_ingest #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_ingest (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_chan_tdata (s_axis_chan_tdata),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(s_axis_chan_tready),
      .s_axis_chan_tlast (s_axis_chan_tlast),
      .ctrl              (ctrl.ingest),
      .rows              (rows.src)
  );

  gmd_gram_array #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gram_array (
      .clk  (clk),
      .rst_n(rst_n),
      .rows (rows.dst),
      .gram (gram.src)
  );

  gmd_inverter #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_inverter (
      .clk     (clk),
      .rst_n   (rst_n),
      .rows    (rows.dst),
      .gram    (gram.dst),
      .order   (order.src),
      .chol    (chol.dst),
      .state_wr(state_wr.src)
  );

  gmd_perm_chol u_perm_chol (
      .clk  (clk),
      .rst_n(rst_n),
      .gram (gram.dst),
      .order(order.dst),
      .chol (chol.src)
  );

  gmd_state_mem #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_state_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (state_wr.dst),
      .bank (bank.mem),
      .rd   (state_rd.mem)
  );

  // MONITORS
  assign wr_valid    = state_wr.valid;
  assign wr_bank     = state_wr.bank;
  assign wr_sc       = state_wr.sc;
  assign wr_word     = state_wr.word;
  assign wr_data     = state_wr.data;
  assign wr_last_sc  = state_wr.last_sc;
  assign wr_ill      = state_wr.ill;
  assign order_valid = order.valid;
  assign order_sc    = order.sc;
  assign chol_valid  = chol.valid;
  assign chol_rot    = chol.rot;

endmodule
