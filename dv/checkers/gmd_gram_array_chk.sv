// Row contract and fixed latency of gmd_gram_array, bound to every instance.
module gmd_gram_array_chk #(
    parameter  int unsigned NUM_RX = 8,
    localparam int unsigned ROW_W  = $clog2(NUM_RX)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [ROW_W-1:0] in_row,
    input logic             in_last,
    input logic             out_valid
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

  localparam int unsigned LATENCY = 4;

  // INPUT CONTRACT
  first_row_is_zero :
  assert property (@(posedge clk) disable iff (!armed) in_valid && !$past(in_valid && !in_last) |-> in_row == '0);
  rows_consecutive :
  assert property (@(posedge clk) disable iff (!armed) in_valid && !in_last |=> in_valid && in_row == $past(
      in_row
  ) + 1'b1);
  last_on_last_row :
  assert property (@(posedge clk) disable iff (!armed) in_valid |-> in_last == (in_row == ROW_W'(NUM_RX - 1)));

  // LATENCY
  result_follows_last :
  assert property (@(posedge clk) disable iff (!armed) in_valid && in_last |-> ##LATENCY out_valid);
  result_only_after_last :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> $past(in_valid && in_last, LATENCY));

endmodule

bind gmd_gram_array gmd_gram_array_chk #(.NUM_RX(NUM_RX)) u_gram_array_chk (.*);
