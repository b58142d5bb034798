// Pipelined signed multiplier with the second operand split in halves.
module gmd_ldl_mul #(
    parameter int unsigned A_W    = 32,
    parameter int unsigned B_W    = 32,
    parameter bit          IN_REG = 1'b0  // register the operands first, one cycle more
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product  // 2 + IN_REG cycles after a and b
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned LO_PROD_W = A_W + LO_W + 1;
  localparam int unsigned HI_PROD_W = A_W + HI_W;
  localparam int unsigned PROD_W = A_W + B_W;

  logic signed [LO_PROD_W-1:0] part_lo;
  logic signed [HI_PROD_W-1:0] part_hi;
  logic signed [      A_W-1:0] a_lo;
  logic signed [      A_W-1:0] a_hi;
  logic signed [       LO_W:0] b_lo;
  logic signed [     HI_W-1:0] b_hi;

  // OPERANDS
  // Each half product reads its own copy of a, so that the partial products start at a
  // register of this module and the source register drives only these copies.
  if (IN_REG) begin : g_in_reg
    always_ff @(posedge clk) begin
      a_lo <= a;
      a_hi <= a;
      b_lo <= $signed({1'b0, b[LO_W-1:0]});
      b_hi <= b[B_W-1:LO_W];
    end
  end else begin : g_in_wire
    assign a_lo = a;
    assign a_hi = a;
    assign b_lo = $signed({1'b0, b[LO_W-1:0]});
    assign b_hi = b[B_W-1:LO_W];
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    part_lo <= LO_PROD_W'(a_lo) * LO_PROD_W'(b_lo);
    part_hi <= HI_PROD_W'(a_hi) * HI_PROD_W'(b_hi);
  end

  // RECOMBINE
  always_ff @(posedge clk) begin
    product <= (PROD_W'(part_hi) <<< LO_W) + PROD_W'(part_lo);
  end

endmodule
