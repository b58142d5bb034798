// Call spacing and fixed latency of gmd_inv_gnorm, bound to every instance.
module gmd_inv_gnorm_chk
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned GROUPS = 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            in_en,
    input logic                                            out_en,
    input logic    [DIM-1:0][DIM*GROUPS-1:0][G_CPLX_W-1:0] out_g,
    input logic    [DIM-1:0][   G_EXP_W-1:0]               out_exp,
    input gnoise_t [DIM-1:0]                               out_noise
);

  // ARMING
  // Properties start only after an edge past the first has sampled rst_n low. At 0 ns the copy of
  // clk in one module can rise from its random start value while another's does not, so the first
  // edge sees start values that the rest of the block never clocked. Both initializers are needed.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;  // an edge came before this one
  logic reset_sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always_ff @(posedge clk) begin
    clocked <= 1'b1;
    if (clocked && !rst_n) reset_sampled <= 1'b1;
  end

  assign armed = rst_n && reset_sampled;

  localparam int unsigned SPACING = 4;

  // CALL HISTORY
  logic [GNORM_LATENCY-1:0] en_history;

  always_ff @(posedge clk) begin
    if (!rst_n) en_history <= '0;
    else en_history <= {en_history[GNORM_LATENCY-2:0], in_en};
  end

  // PROPERTIES
  // Every pipeline register holds one call until the next, so a closer call would overwrite the
  // rows or the noise before they leave.
  call_spacing :
  assert property (@(posedge clk) disable iff (!armed) in_en |=> !in_en [* (SPACING - 1)]);

  result_matches_call :
  assert property (@(posedge clk) disable iff (!armed) out_en == en_history[GNORM_LATENCY-1]);

  result_known :
  assert property (@(posedge clk) disable iff (!armed) out_en |-> !$isunknown(
      {out_g, out_exp, out_noise}
  ));

endmodule

bind gmd_inv_gnorm gmd_inv_gnorm_chk #(
    .GROUPS(GROUPS)
) u_inv_gnorm_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_en    (in_en),
    .out_en   (out_en),
    .out_g    (out_g),
    .out_exp  (out_exp),
    .out_noise(out_noise)
);
