// Datapath delay line of fixed depth.
module gmd_ldl_delay #(
    parameter int unsigned W     = 8,
    parameter int unsigned DEPTH = 1
) (
    // A delay of zero is a wire and leaves the clock unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [W-1:0] in_data,
    output logic [W-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_pipe
    logic [W-1:0] taps[DEPTH];

    always_ff @(posedge clk) begin
      taps[0] <= in_data;
      for (int i = 1; i < DEPTH; i++) taps[i] <= taps[i-1];
    end

    assign out_data = taps[DEPTH-1];
  end

endmodule
