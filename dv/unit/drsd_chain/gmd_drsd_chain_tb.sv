// Flat-port harness around the DRSD detection units, front end to minimum tracker.
module gmd_drsd_chain_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter  int unsigned NUM_RX      = 8,
    parameter  int unsigned NUM_STREAMS = 8,
    localparam int unsigned WORD_W      = state_word_w(NUM_RX),
    localparam int unsigned LANES       = NUM_STREAMS / 2
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           det_valid,
    input  logic                                           det_half,
    input  logic       [NUM_RX-1:0][CPLX_W-1:0]           det_y,
    input  logic       [WORD_W-1:0]                        det_state,
    input  vec_tag_t                                       det_tag,
    input  prior_rec_t                                     det_prior,
    output logic                                           llr_valid,
    output logic                                           llr_half,
    output logic       [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                           llr_ill,
    output vec_tag_t                                       llr_tag
);

  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det_bus ();
  gmd_rot_if rot_bus ();
  gmd_cand_if cand_bus ();
  gmd_metric_if metric_bus ();
  gmd_llr_if #(.LANES(LANES)) llr_bus ();

  assign det_bus.valid = det_valid;
  assign det_bus.half  = det_half;
  assign det_bus.y     = det_y;
  assign det_bus.state = det_state;
  assign det_bus.tag   = det_tag;
  assign det_bus.prior = det_prior;

  gmd_drsd_front #(
      .NUM_RX(NUM_RX)
  ) u_front (
      .clk  (clk),
      .rst_n(rst_n),
      .det  (det_bus.dst),
      .rot  (rot_bus.src)
  );

  gmd_cand_gen u_cand_gen (
      .clk  (clk),
      .rst_n(rst_n),
      .rot  (rot_bus.dst),
      .cand (cand_bus.src)
  );

  gmd_sic_array u_sic_array (
      .clk   (clk),
      .rst_n (rst_n),
      .cand  (cand_bus.dst),
      .metric(metric_bus.src)
  );

  gmd_min_tracker #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_min_tracker (
      .clk   (clk),
      .rst_n (rst_n),
      .metric(metric_bus.dst),
      .llr   (llr_bus.src)
  );

  assign llr_valid = llr_bus.valid;
  assign llr_half  = llr_bus.half;
  assign llr_llr   = llr_bus.llr;
  assign llr_ill   = llr_bus.ill;
  assign llr_tag   = llr_bus.tag;

endmodule
