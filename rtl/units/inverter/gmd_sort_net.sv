// Pipelined sorting network returning the ascending order of its keys.
module gmd_sort_net #(
    parameter int unsigned N     = 8,
    parameter int unsigned KEY_W = 32,
    parameter int unsigned IDX_W = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [N-1:0][KEY_W-1:0] in_key,
    output logic                    out_valid,
    output logic [N-1:0][IDX_W-1:0] out_index   // entry 0 holds the smallest key
);

  assign out_valid = 1'b0;
  assign out_index = '0;

endmodule
