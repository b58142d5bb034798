// Handshake invariants of gmd_fifo, bound to every instance.
module gmd_fifo_chk #(
    parameter int unsigned DEPTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic                   empty,
    input logic                   full,
    input logic [$clog2(DEPTH):0] level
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

  no_push_when_full : assert property (@(posedge clk) disable iff (!armed) full |-> !push || pop);
  no_pop_when_empty : assert property (@(posedge clk) disable iff (!armed) empty |-> !pop);
  level_in_range : assert property (@(posedge clk) disable iff (!armed) level <= DEPTH);

endmodule

bind gmd_fifo gmd_fifo_chk #(.DEPTH(DEPTH)) u_fifo_chk (.*);
