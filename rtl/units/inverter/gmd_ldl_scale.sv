// Complex value times an unsigned mantissa, rounded at a variable shift.
module gmd_ldl_scale
  import gmd_ldl_pkg::SHIFT_W;
#(
    parameter int unsigned A_W   = 40,
    parameter int unsigned M_W   = 25,
    parameter int unsigned OUT_W = 36
) (
    input  logic                                 clk,
    input  logic signed [        1:0][  A_W-1:0] a,      // {imag, real}
    input  logic        [    M_W-1:0]            mant,
    input  logic        [SHIFT_W-1:0]            shift,  // three cycles after a, at least 1
    output logic signed [        1:0][OUT_W-1:0] result  // four cycles after a, unregistered
);

  localparam int unsigned PROD_W = A_W + M_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;

  localparam prod_t ONE = 1;
  localparam prod_t OUT_MAX = (prod_t'(1) <<< (OUT_W - 1)) - ONE;
  localparam prod_t OUT_MIN = -(prod_t'(1) <<< (OUT_W - 1));

  for (genvar c = 0; c < 2; c++) begin : g_part
    prod_t product;
    prod_t shifted;
    prod_t rounded;

    gmd_ldl_mul #(
        .A_W    (A_W),
        .B_W    (M_W + 1),
        .IN_REG (1'b1),
        .SPLIT_A(1'b1)
    ) u_mul (
        .clk    (clk),
        .a      (a[c]),
        .b      ($signed({1'b0, mant})),
        .product(product)
    );

    always_ff @(posedge clk) begin
      shifted <= product >>> (shift - SHIFT_W'(1));
    end

    assign rounded = (shifted + ONE) >>> 1;

    always_comb begin
      if (rounded > OUT_MAX) result[c] = OUT_W'(OUT_MAX);
      else if (rounded < OUT_MIN) result[c] = OUT_W'(OUT_MIN);
      else result[c] = OUT_W'(rounded);
    end
  end

endmodule
