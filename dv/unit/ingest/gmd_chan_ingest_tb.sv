// Flat-port harness around the channel ingest for the unit test.
module gmd_chan_ingest_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned ROW_W = $clog2(NUM_RX)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [            AXIS_W-1:0] s_axis_chan_tdata,
    input  logic                          s_axis_chan_tvalid,
    output logic                          s_axis_chan_tready,
    input  logic                          s_axis_chan_tlast,
    input  logic                          head_valid,
    input  logic [          PKT_ID_W-1:0] head_pkt_id,
    input  logic [      STREAM_CNT_W-1:0] head_num_rx,
    input  logic [      STREAM_CNT_W-1:0] head_num_streams,
    input  logic [          SC_CNT_W-1:0] head_num_sc,
    input  logic                          head_drsd,
    input  logic                          head_pair,
    input  logic                          start,
    input  logic                          start_bank,
    input  logic [           FLOOR_W-1:0] start_floor,
    input  logic [       ILL_SHIFT_W-1:0] start_ill_shift,
    input  logic                          abort_pre,
    output logic                          noise_ready,
    output logic                          chan_done,
    output logic                          sc_issue,
    output logic                          sc_issue_bank,
    output logic                          frame_err,
    output logic [          PKT_ID_W-1:0] frame_err_id,
    output logic                          row_valid,
    output logic [             ROW_W-1:0] row_index,
    output logic                          row_last,
    output logic [NUM_STREAMS*CPLX_W-1:0] row_h_norm,
    output logic [NUM_STREAMS*CPLX_W-1:0] row_h_fold,
    output logic [           NOISE_W-1:0] row_noise_var,
    output logic                          tag_bank,
    output logic [              SC_W-1:0] tag_sc,
    output logic                          tag_last,
    output logic [             EXP_W-1:0] tag_e,
    output logic [               P_W-1:0] tag_lambda,
    output logic [      STREAM_CNT_W-1:0] tag_num_streams,
    output logic [       ILL_SHIFT_W-1:0] tag_ill_shift,
    output logic                          tag_drsd,
    output logic                          tag_pair
);

  gmd_pre_ctrl_if ctrl ();
  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();

  always_comb begin
    ctrl.head_desc             = '0;
    ctrl.head_desc.pkt_id      = head_pkt_id;
    ctrl.head_desc.num_rx      = head_num_rx;
    ctrl.head_desc.num_streams = head_num_streams;
    ctrl.head_desc.num_sc      = head_num_sc;
    ctrl.head_desc.mode        = head_drsd ? MODE_DRSD : MODE_MMSE;
    ctrl.head_desc.pair        = head_pair;
  end

  assign ctrl.head_valid      = head_valid;
  assign ctrl.start           = start;
  assign ctrl.start_bank      = start_bank;
  assign ctrl.start_floor     = start_floor;
  assign ctrl.start_ill_shift = start_ill_shift;
  assign ctrl.abort           = abort_pre;
  assign noise_ready          = ctrl.noise_ready;
  assign chan_done            = ctrl.chan_done;
  assign sc_issue             = ctrl.sc_issue;
  assign sc_issue_bank        = ctrl.sc_issue_bank;
  assign frame_err            = ctrl.frame_err;
  assign frame_err_id         = ctrl.frame_err_id;

  assign row_valid            = rows.valid;
  assign row_index            = rows.row;
  assign row_last             = rows.last_row;
  assign row_h_norm           = rows.h_norm;
  assign row_h_fold           = rows.h_fold;
  assign row_noise_var        = rows.noise_var;
  assign tag_bank             = rows.tag.bank;
  assign tag_sc               = rows.tag.sc;
  assign tag_last             = rows.tag.last;
  assign tag_e                = rows.tag.e;
  assign tag_lambda           = rows.tag.lambda;
  assign tag_num_streams      = rows.tag.num_streams;
  assign tag_ill_shift        = rows.tag.ill_shift;
  assign tag_drsd             = rows.tag.drsd;
  assign tag_pair             = rows.tag.pair;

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
      .ctrl              (ctrl),
      .rows              (rows)
  );

endmodule
