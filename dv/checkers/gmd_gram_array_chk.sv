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

  localparam int unsigned LATENCY = 4;

  // INPUT CONTRACT
  first_row_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !$past(in_valid && !in_last) |-> in_row == '0);
  rows_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |=> in_valid && in_row == $past(
      in_row
  ) + 1'b1);
  last_on_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_last == (in_row == ROW_W'(NUM_RX - 1)));

  // LATENCY
  result_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##LATENCY out_valid);
  result_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid && in_last, LATENCY));

endmodule

bind gmd_gram_array gmd_gram_array_chk #(.NUM_RX(NUM_RX)) u_gram_array_chk (.*);
