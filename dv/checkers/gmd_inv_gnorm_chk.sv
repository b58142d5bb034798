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
    input ufloat_t [DIM-1:0]                               out_noise
);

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
  assert property (@(posedge clk) disable iff (!rst_n) in_en |=> !in_en [* (SPACING - 1)]);

  result_matches_call :
  assert property (@(posedge clk) disable iff (!rst_n) out_en == en_history[GNORM_LATENCY-1]);

  result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_en |-> !$isunknown(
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
