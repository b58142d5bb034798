// Input spacing, held inputs and fixed latency of gmd_inv_cpl, bound to every instance.
module gmd_inv_cpl_chk
  import gmd_inv_pkg::*;
#(
    parameter int unsigned PAIRS = 28
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input cmant_t [PAIRS-1:0]     in_pair,
    input mexp_t  [PAIRS-1:0]     in_pair_x,
    input logic                   out_valid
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

  // INPUT HISTORY
  logic [CPL_LATENCY-1:0] valid_history;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_history <= '0;
    else valid_history <= {valid_history[CPL_LATENCY-2:0], in_valid};
  end

  // PROPERTIES
  // The lanes read one group of components per cycle, so a closer input or an entry that moves
  // within the period would mix two subcarriers.
  input_spacing :
  assert property (@(posedge clk) disable iff (!armed) in_valid |=> !in_valid [* (PERIOD - 1)]);

  input_held :
  assert property (@(posedge clk) disable iff (!armed)
      in_valid |=> ($stable(in_pair) && $stable(in_pair_x)) [* (PERIOD - 1)]);

  result_matches_input :
  assert property (@(posedge clk) disable iff (!armed) out_valid == valid_history[CPL_LATENCY-1]);

endmodule

bind gmd_inv_cpl gmd_inv_cpl_chk #(
    .PAIRS(PAIRS)
) u_inv_cpl_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_pair  (in_pair),
    .in_pair_x(in_pair_x),
    .out_valid(out_valid)
);
