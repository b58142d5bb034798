// Two-stage signed multiplier with the second operand split in halves.
module gmd_ldl_mul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 32
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product  // two cycles after a and b
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned LO_PROD_W = A_W + LO_W + 1;
  localparam int unsigned HI_PROD_W = A_W + HI_W;
  localparam int unsigned PROD_W = A_W + B_W;

  logic signed [LO_PROD_W-1:0] part_lo;
  logic signed [HI_PROD_W-1:0] part_hi;
  logic signed [       LO_W:0] b_lo;
  logic signed [     HI_W-1:0] b_hi;

  assign b_lo = $signed({1'b0, b[LO_W-1:0]});
  assign b_hi = b[B_W-1:LO_W];

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    part_lo <= LO_PROD_W'(a) * LO_PROD_W'(b_lo);
    part_hi <= HI_PROD_W'(a) * HI_PROD_W'(b_hi);
  end

  // RECOMBINE
  always_ff @(posedge clk) begin
    product <= (PROD_W'(part_hi) <<< LO_W) + PROD_W'(part_lo);
  end

endmodule
