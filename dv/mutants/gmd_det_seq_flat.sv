// Flat-port wrapper around gmd_det_seq for the equivalence proofs of its mutants.
module gmd_det_seq_flat
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    parameter int unsigned CREDITS = 128,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned HALF = NUM_STREAMS / 2
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic       [      AXIS_W-1:0]                              s_axis_vec_tdata,
    input  logic                                                       s_axis_vec_tvalid,
    output logic                                                       s_axis_vec_tready,
    input  logic                                                       s_axis_vec_tlast,
    input  logic       [PRIOR_BEAT_W-1:0]                              s_axis_prior_tdata,
    input  logic                                                       s_axis_prior_tvalid,
    output logic                                                       s_axis_prior_tready,
    input  logic                                                       s_axis_prior_tlast,
    input  logic                                                       head_valid,
    input  desc_t                                                      head_desc,
    input  logic                                                       head_bank,
    input  logic                                                       head_drain,
    input  logic                                                       head_ready,
    input  logic                                                       abort,
    input  logic       [    PKT_ID_W-1:0]                              abort_id,
    output logic                                                       head_take,
    output logic                                                       bank_release,
    output logic                                                       release_bank,
    output logic                                                       vec_done,
    output logic                                                       abort_hit,
    output logic                                                       abort_miss,
    output logic                                                       frame_err,
    output logic       [    PKT_ID_W-1:0]                              frame_err_id,
    output logic                                                       prior_frame_err,
    output logic       [    PKT_ID_W-1:0]                              prior_frame_err_id,
    output logic                                                       rd_req,
    output logic                                                       rd_bank,
    output logic       [        SC_W-1:0]                              rd_sc,
    output logic                                                       rd_word,
    input  logic                                                       rd_rsp_valid,
    input  logic       [      WORD_W-1:0]                              rd_rsp_data,
    output logic                                                       det_valid,
    output logic                                                       det_half,
    output logic       [      NUM_RX-1:0][      CPLX_W-1:0]            det_y,
    output logic       [      WORD_W-1:0]                              det_state,
    output vec_tag_t                                                   det_tag,
    output prior_rec_t                                                 det_prior,
    output logic                                                       drsd_valid,
    output logic                                                       drsd_half,
    output logic       [      NUM_RX-1:0][      CPLX_W-1:0]            drsd_y,
    output logic       [      WORD_W-1:0]                              drsd_state,
    output vec_tag_t                                                   drsd_tag,
    output prior_rec_t                                                 drsd_prior,
    output logic                                                       erase_valid,
    output logic                                                       erase_half,
    output logic       [        HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] erase_llr,
    output logic                                                       erase_ill,
    output vec_tag_t                                                   erase_tag,
    input  logic                                                       beat_return,
    input  logic                                                       rec_done,
    input  path_e                                                      rec_path
);

  gmd_det_ctrl_if ctrl_if ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) rd_if ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det_if ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) drsd_det_if ();
  gmd_llr_if #(.LANES(HALF)) erase_if ();
  gmd_credit_if credit_if ();

  // JOB CONTROL
  assign ctrl_if.head_valid    = head_valid;
  assign ctrl_if.head_desc     = head_desc;
  assign ctrl_if.head_bank     = head_bank;
  assign ctrl_if.head_drain    = head_drain;
  assign ctrl_if.head_ready    = head_ready;
  assign ctrl_if.abort         = abort;
  assign ctrl_if.abort_id      = abort_id;
  assign head_take             = ctrl_if.head_take;
  assign bank_release          = ctrl_if.bank_release;
  assign release_bank          = ctrl_if.release_bank;
  assign vec_done              = ctrl_if.vec_done;
  assign abort_hit             = ctrl_if.abort_hit;
  assign abort_miss            = ctrl_if.abort_miss;
  assign frame_err             = ctrl_if.frame_err;
  assign frame_err_id          = ctrl_if.frame_err_id;
  assign prior_frame_err       = ctrl_if.prior_frame_err;
  assign prior_frame_err_id    = ctrl_if.prior_frame_err_id;

  // STATE READS
  assign rd_req                = rd_if.req;
  assign rd_bank               = rd_if.bank;
  assign rd_sc                 = rd_if.sc;
  assign rd_word               = rd_if.word;
  assign rd_if.rsp_valid       = rd_rsp_valid;
  assign rd_if.rsp_data        = rd_rsp_data;

  // DETECTION PORTS
  assign det_valid             = det_if.valid;
  assign det_half              = det_if.half;
  assign det_y                 = det_if.y;
  assign det_state             = det_if.state;
  assign det_tag               = det_if.tag;
  assign det_prior             = det_if.prior;
  assign drsd_valid            = drsd_det_if.valid;
  assign drsd_half             = drsd_det_if.half;
  assign drsd_y                = drsd_det_if.y;
  assign drsd_state            = drsd_det_if.state;
  assign drsd_tag              = drsd_det_if.tag;
  assign drsd_prior            = drsd_det_if.prior;
  assign erase_valid           = erase_if.valid;
  assign erase_half            = erase_if.half;
  assign erase_llr             = erase_if.llr;
  assign erase_ill             = erase_if.ill;
  assign erase_tag             = erase_if.tag;

  // CREDITS
  assign credit_if.beat_return = beat_return;
  assign credit_if.rec_done    = rec_done;
  assign credit_if.rec_path    = rec_path;

  gmd_det_seq #(
      .NUM_RX         (NUM_RX),
      .NUM_STREAMS    (NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS),
      .CREDITS        (CREDITS)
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
      .ctrl               (ctrl_if.seq),
      .rd                 (rd_if.seq),
      .det                (det_if.src),
      .drsd_det           (drsd_det_if.src),
      .erase              (erase_if.src),
      .credit             (credit_if.seq)
  );

endmodule
