// Pipelined signed multiplier built from partial products of operand halves.
module gmd_ldl_mul #(
    parameter int unsigned A_W     = 32,
    parameter int unsigned B_W     = 32,
    parameter bit          IN_REG  = 1'b0,  // register the operands first, one cycle more
    parameter bit          SPLIT_A = 1'b0   // split a in halves too, four partial products
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product  // 2 + IN_REG cycles after a and b
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned PROD_W = A_W + B_W;

  // SPLIT_A = 0 uses only the upper row of parts, with all of a as its high half.
  localparam int unsigned A_LO_W = SPLIT_A ? A_W / 2 : 0;
  localparam int unsigned A_HI_W = A_W - A_LO_W;
  localparam int unsigned PARTS = SPLIT_A ? 4 : 2;

  typedef logic signed [PROD_W-1:0] prod_t;

  // PARTIAL PRODUCTS
  // Part p takes the high half of b for odd p and the high half of a for p >= 2. Low halves
  // are unsigned, so they get a zero sign bit.
  prod_t [PARTS-1:0] part;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    localparam bit B_HIGH = (p % 2) == 1;
    localparam bit A_HIGH = (PARTS == 2) || (p / 2) == 1;
    localparam int unsigned AP_W = A_HIGH ? A_HI_W : A_LO_W + 1;
    localparam int unsigned BP_W = B_HIGH ? HI_W : LO_W + 1;
    localparam int unsigned PP_W = AP_W + BP_W;
    localparam int unsigned SHIFT = (A_HIGH ? A_LO_W : 0) + (B_HIGH ? LO_W : 0);

    logic signed [AP_W-1:0] a_in;
    logic signed [BP_W-1:0] b_in;
    logic signed [AP_W-1:0] a_part;
    logic signed [BP_W-1:0] b_part;
    logic signed [PP_W-1:0] partial;

    if (A_HIGH) begin : g_a_high
      assign a_in = a[A_W-1:A_LO_W];
    end else begin : g_a_low
      assign a_in = $signed({1'b0, a[A_LO_W-1:0]});
    end

    if (B_HIGH) begin : g_b_high
      assign b_in = b[B_W-1:LO_W];
    end else begin : g_b_low
      assign b_in = $signed({1'b0, b[LO_W-1:0]});
    end

    // Every part reads its own copy of the operands, so that it starts at a register of this
    // module and the source register drives only these copies.
    if (IN_REG) begin : g_in_reg
      always_ff @(posedge clk) begin
        a_part <= a_in;
        b_part <= b_in;
      end
    end else begin : g_in_wire
      assign a_part = a_in;
      assign b_part = b_in;
    end

    always_ff @(posedge clk) begin
      partial <= PP_W'(a_part) * PP_W'(b_part);
    end

    assign part[p] = prod_t'(partial) <<< SHIFT;
  end

  // RECOMBINE
  always_ff @(posedge clk) begin
    prod_t sum;
    sum = '0;
    for (int p = 0; p < int'(PARTS); p++) sum += part[p];
    product <= sum;
  end

endmodule
