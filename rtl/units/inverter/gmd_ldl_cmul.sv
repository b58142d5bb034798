// Four real products of two complex operands, one multiplier each.
module gmd_ldl_cmul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 32
) (
    input  logic                           clk,
    input  logic signed [1:0][    A_W-1:0] a,    // {imag, real}
    input  logic signed [1:0][    B_W-1:0] b,    // {imag, real}
    output logic signed [3:0][A_W+B_W-1:0] part  // rr, ri, ii, ir, 3 cycles after a and b
);

  for (genvar c = 0; c < 4; c++) begin : g_part
    gmd_ldl_mul #(
        .A_W    (A_W),
        .B_W    (B_W),
        .IN_REG (1'b1),
        .SPLIT_A(1'b1)
    ) u_mul (
        .clk    (clk),
        .a      (a[c/2]),
        .b      (b[(c==1||c==2)?1 : 0]),
        .product(part[c])
    );
  end

endmodule
