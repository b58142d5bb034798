// Flat-port harness around gmd_linear_det for the unit test.
module gmd_linear_det_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned LANES = NUM_STREAMS / 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  det_valid,
    input  logic                                  det_half,
    input  logic       [NUM_RX-1:0][  CPLX_W-1:0] det_y,
    input  logic       [WORD_W-1:0]               det_state,
    input  vec_tag_t                              det_tag,
    input  prior_rec_t                            det_prior,
    output logic                                  est_valid,
    output logic                                  est_half,
    output logic       [ LANES-1:0][ 2*EST_W-1:0] est_est,
    output logic       [ LANES-1:0][UFLOAT_W-1:0] est_sinr,
    output logic                                  est_ill,
    output vec_tag_t                              est_tag
);

  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det_bus ();

  gmd_est_if #(.LANES(LANES)) est_bus ();

  assign det_bus.valid = det_valid;
  assign det_bus.half  = det_half;
  assign det_bus.y     = det_y;
  assign det_bus.state = det_state;
  assign det_bus.tag   = det_tag;
  assign det_bus.prior = det_prior;

  gmd_linear_det #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_linear_det (
      .clk  (clk),
      .rst_n(rst_n),
      .det  (det_bus.dst),
      .est  (est_bus.src)
  );

  assign est_valid = est_bus.valid;
  assign est_half  = est_bus.half;
  assign est_est   = est_bus.est;
  assign est_sinr  = est_bus.sinr;
  assign est_ill   = est_bus.ill;
  assign est_tag   = est_bus.tag;

endmodule
