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

  no_push_when_full : assert property (@(posedge clk) disable iff (!rst_n) full |-> !push || pop);
  no_pop_when_empty : assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop);
  level_in_range : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);

endmodule

bind gmd_fifo gmd_fifo_chk #(.DEPTH(DEPTH)) u_fifo_chk (.*);
