// Flat-port harness around gmd_soft_sym for the unit test.
module gmd_soft_sym_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       det_valid,
    input  logic                                       det_half,
    input  vec_tag_t                                   det_tag,
    input  prior_rec_t                                 det_prior,
    output logic                                       soft_valid,
    output logic       [NUM_STREAMS-1:0][2*XBAR_W-1:0] soft_xbar,
    output logic       [NUM_STREAMS-1:0][   VAR_W-1:0] soft_variance
);

  gmd_det_if det_bus ();
  gmd_soft_if #(.NUM_STREAMS(NUM_STREAMS)) soft_bus ();

  assign det_bus.valid = det_valid;
  assign det_bus.half  = det_half;
  assign det_bus.y     = '0;
  assign det_bus.state = '0;
  assign det_bus.tag   = det_tag;
  assign det_bus.prior = det_prior;

  gmd_soft_sym #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_soft_sym (
      .clk    (clk),
      .rst_n  (rst_n),
      .det    (det_bus.dst),
      .symbols(soft_bus.src)
  );

  assign soft_valid    = soft_bus.valid;
  assign soft_xbar     = soft_bus.xbar;
  assign soft_variance = soft_bus.variance;

endmodule
