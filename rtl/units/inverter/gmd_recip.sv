// Newton-Raphson reciprocal of a normalized unsigned mantissa.
module gmd_recip #(
    parameter int unsigned IN_W  = 30,
    parameter int unsigned OUT_W = 26
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] in_x,  // MSB set, value in [0.5, 1)
    output logic [OUT_W-1:0] out_y  // U1.(OUT_W-1), fixed latency
);

  assign out_y = '0;

endmodule
