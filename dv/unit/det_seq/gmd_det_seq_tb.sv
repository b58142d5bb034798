// Detection side with flat ports: sequencer, state memory and LLR assembler.
module gmd_det_seq_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 64,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned HALF = NUM_STREAMS / 2,
    localparam int unsigned DESC_W = $bits(desc_t),
    localparam int unsigned TAG_W = $bits(vec_tag_t),
    localparam int unsigned HALF_LLR_W = HALF * MAX_SYM_BITS * LLR_W,
    localparam int unsigned PRIOR_W = $bits(prior_rec_t)
) (
    input logic clk,
    input logic rst_n,

    // VECTOR STREAM
    input  logic [AXIS_W-1:0] s_axis_vec_tdata,
    input  logic              s_axis_vec_tvalid,
    output logic              s_axis_vec_tready,
    input  logic              s_axis_vec_tlast,

    // PRIOR STREAM
    input  logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input  logic                    s_axis_prior_tvalid,
    output logic                    s_axis_prior_tready,
    input  logic                    s_axis_prior_tlast,

    // JOB CONTROL STAND-IN
    input  logic                head_valid,
    input  logic [  DESC_W-1:0] head_desc,
    input  logic                head_bank,
    input  logic                head_drain,
    input  logic                head_ready,
    output logic                head_take,
    output logic                bank_release,
    output logic                release_bank,
    output logic                vec_done,
    input  logic                abort_det,
    input  logic [PKT_ID_W-1:0] abort_id,
    output logic                abort_hit,
    output logic                abort_miss,
    output logic                frame_err,
    output logic [PKT_ID_W-1:0] frame_err_id,
    output logic                prior_frame_err,
    output logic [PKT_ID_W-1:0] prior_frame_err_id,
    input  logic [ 2*BANKS-1:0] bank_state,
    input  logic [   BANKS-1:0] bank_squash,
    output logic                retire,
    output logic                retire_bank,
    output logic                retire_last,
    output logic                retire_ill,
    output logic                retire_dropped,

    // INVERTER STAND-IN
    input logic              wr_valid,
    input logic              wr_bank,
    input logic [  SC_W-1:0] wr_sc,
    input logic              wr_word,
    input logic [WORD_W-1:0] wr_data,
    input logic              wr_last_sc,
    input logic              wr_ill,

    // DETECTOR AND DEMAPPER STAND-IN
    output logic                     det_valid,
    output logic                     det_half,
    output logic [NUM_RX*CPLX_W-1:0] det_y,
    output logic [       WORD_W-1:0] det_state,
    output logic [        TAG_W-1:0] det_tag,
    output logic [      PRIOR_W-1:0] det_prior,
    input  logic                     demap_valid,
    input  logic                     demap_half,
    input  logic [   HALF_LLR_W-1:0] demap_llr,
    input  logic                     demap_ill,
    input  logic [        TAG_W-1:0] demap_tag,

    // DRSD DATAPATH STAND-IN
    output logic                     drsd_det_valid,
    output logic                     drsd_det_half,
    output logic [NUM_RX*CPLX_W-1:0] drsd_det_y,
    output logic [       WORD_W-1:0] drsd_det_state,
    output logic [        TAG_W-1:0] drsd_det_tag,
    output logic [      PRIOR_W-1:0] drsd_det_prior,
    input  logic                     drsd_valid,
    input  logic                     drsd_half,
    input  logic [   HALF_LLR_W-1:0] drsd_llr,
    input  logic                     drsd_ill,
    input  logic [        TAG_W-1:0] drsd_tag,

    // LLR STREAM
    output logic [LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output logic [ LLR_LANES-1:0] m_axis_llr_tkeep,
    output logic [   TUSER_W-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic                  m_axis_llr_tlast,

    // RECORD EVENTS
    output logic                rec_done,
    output logic [         1:0] rec_path,
    output logic                cmpl_rec,
    output logic [PKT_ID_W-1:0] cmpl_rec_id,
    output logic                cmpl_rec_erasure,
    output logic                cmpl_rec_last
);

  gmd_det_ctrl_if ctrl_if ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) wr_if ();
  gmd_bank_if bank_if ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) rd_if ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det_if ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) drsd_det_if ();
  gmd_llr_if #(.LANES(HALF)) demap_if ();
  gmd_llr_if #(.LANES(HALF)) drsd_if ();
  gmd_llr_if #(.LANES(HALF)) erase_if ();
  gmd_credit_if credit_if ();
  gmd_cmpl_if cmpl_if ();

  // JOB CONTROL
  assign ctrl_if.head_valid = head_valid;
  assign ctrl_if.head_desc = desc_t'(head_desc);
  assign ctrl_if.head_bank = head_bank;
  assign ctrl_if.head_drain = head_drain;
  assign ctrl_if.head_ready = head_ready;
  assign ctrl_if.abort = abort_det;
  assign ctrl_if.abort_id = abort_id;
  assign head_take = ctrl_if.head_take;
  assign bank_release = ctrl_if.bank_release;
  assign release_bank = ctrl_if.release_bank;
  assign vec_done = ctrl_if.vec_done;
  assign abort_hit = ctrl_if.abort_hit;
  assign abort_miss = ctrl_if.abort_miss;
  assign frame_err = ctrl_if.frame_err;
  assign frame_err_id = ctrl_if.frame_err_id;
  assign prior_frame_err = ctrl_if.prior_frame_err;
  assign prior_frame_err_id = ctrl_if.prior_frame_err_id;
  assign bank_if.state = bank_state;
  assign bank_if.squash = bank_squash;
  assign retire = bank_if.retire;
  assign retire_bank = bank_if.retire_bank;
  assign retire_last = bank_if.retire_last;
  assign retire_ill = bank_if.retire_ill;
  assign retire_dropped = bank_if.retire_dropped;

  // STATE WRITES
  assign wr_if.valid = wr_valid;
  assign wr_if.bank = wr_bank;
  assign wr_if.sc = wr_sc;
  assign wr_if.word = wr_word;
  assign wr_if.data = wr_data;
  assign wr_if.last_sc = wr_last_sc;
  assign wr_if.ill = wr_ill;

  // DATAPATH
  assign det_valid = det_if.valid;
  assign det_half = det_if.half;
  assign det_y = det_if.y;
  assign det_state = det_if.state;
  assign det_tag = det_if.tag;
  assign det_prior = det_if.prior;
  assign demap_if.valid = demap_valid;
  assign demap_if.half = demap_half;
  assign demap_if.llr = demap_llr;
  assign demap_if.ill = demap_ill;
  assign demap_if.tag = vec_tag_t'(demap_tag);

  assign drsd_det_valid = drsd_det_if.valid;
  assign drsd_det_half = drsd_det_if.half;
  assign drsd_det_y = drsd_det_if.y;
  assign drsd_det_state = drsd_det_if.state;
  assign drsd_det_tag = drsd_det_if.tag;
  assign drsd_det_prior = drsd_det_if.prior;
  assign drsd_if.valid = drsd_valid;
  assign drsd_if.half = drsd_half;
  assign drsd_if.llr = drsd_llr;
  assign drsd_if.ill = drsd_ill;
  assign drsd_if.tag = vec_tag_t'(drsd_tag);

  // RECORD EVENTS
  assign rec_done = credit_if.rec_done;
  assign rec_path = credit_if.rec_path;
  assign cmpl_rec = cmpl_if.rec;
  assign cmpl_rec_id = cmpl_if.rec_id;
  assign cmpl_rec_erasure = cmpl_if.rec_erasure;
  assign cmpl_rec_last = cmpl_if.rec_last;

  gmd_state_mem #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_state_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (wr_if),
      .bank (bank_if),
      .rd   (rd_if)
  );

  gmd_det_seq #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_det_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_vec_tdata   (s_axis_vec_tdata),
      .s_axis_vec_tvalid  (s_axis_vec_tvalid),
      .s_axis_vec_tready  (s_axis_vec_tready),
      .s_axis_vec_tlast   (s_axis_vec_tlast),
      .s_axis_prior_tdata (s_axis_prior_tdata),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(s_axis_prior_tready),
      .s_axis_prior_tlast (s_axis_prior_tlast),
      .ctrl               (ctrl_if),
      .rd                 (rd_if),
      .det                (det_if),
      .drsd_det           (drsd_det_if),
      .erase              (erase_if),
      .credit             (credit_if)
  );

  gmd_llr_assembler #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_llr_assembler (
      .clk              (clk),
      .rst_n            (rst_n),
      .demap            (demap_if),
      .drsd             (drsd_if),
      .erase            (erase_if),
      .credit           (credit_if),
      .cmpl             (cmpl_if),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast)
  );

endmodule
