// Flat-port harness around gmd_demapper for the unit test.
module gmd_demapper_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned LANES = NUM_STREAMS / 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              est_valid,
    input  logic                                              est_half,
    input  logic     [LANES-1:0][     2*EST_W-1:0]            est_est,
    input  logic     [LANES-1:0][    UFLOAT_W-1:0]            est_sinr,
    input  logic                                              est_ill,
    input  vec_tag_t                                          est_tag,
    output logic                                              llr_valid,
    output logic                                              llr_half,
    output logic     [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                              llr_ill,
    output vec_tag_t                                          llr_tag
);

  gmd_est_if #(.LANES(LANES)) est_bus ();
  gmd_llr_if #(.LANES(LANES)) llr_bus ();

  assign est_bus.valid = est_valid;
  assign est_bus.half  = est_half;
  assign est_bus.est   = est_est;
  assign est_bus.sinr  = est_sinr;
  assign est_bus.ill   = est_ill;
  assign est_bus.tag   = est_tag;

  gmd_demapper #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_demapper (
      .clk  (clk),
      .rst_n(rst_n),
      .est  (est_bus.dst),
      .llr  (llr_bus.src)
  );

  assign llr_valid = llr_bus.valid;
  assign llr_half  = llr_bus.half;
  assign llr_llr   = llr_bus.llr;
  assign llr_ill   = llr_bus.ill;
  assign llr_tag   = llr_bus.tag;

endmodule
