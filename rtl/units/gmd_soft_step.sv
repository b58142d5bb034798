// One step of the product form of an axis mean and variance, a product stage and an add stage.
module gmd_soft_step #(
    parameter int unsigned STEP = 2,  // p, from 2 to 5, using bit p - 1
    localparam int unsigned TABLE_W = 16,
    localparam int unsigned MEAN_IN_W = STEP + 15,  // E_(p-1), unsigned
    localparam int unsigned SQUARE_IN_W = 2 * STEP + 15,  // S_(p-1), unsigned
    localparam int unsigned VAR_IN_W = 2 * STEP + 13,  // V_(p-1), unsigned
    localparam int unsigned MEAN_OUT_W = STEP + 16,
    localparam int unsigned SQUARE_OUT_W = 2 * STEP + 17,
    localparam int unsigned VAR_OUT_W = 2 * STEP + 15,
    localparam int unsigned MU_W = 21
) (
    input  logic                           clk,
    input  logic        [     TABLE_W-1:0] in_tanh,       // |t_(p-1)|
    input  logic                           in_negative,   // t_(p-1) below zero
    input  logic        [     TABLE_W-1:0] in_sech2,
    input  logic        [     TABLE_W-1:0] in_tanh2,
    input  logic        [   MEAN_IN_W-1:0] in_mean,
    input  logic        [ SQUARE_IN_W-1:0] in_square,
    input  logic        [    VAR_IN_W-1:0] in_variance,
    input  logic signed [        MU_W-1:0] in_mu,         // axis mean once the axis is done
    input  logic        [             2:0] in_axis_bits,
    output logic        [  MEAN_OUT_W-1:0] out_mean,
    output logic        [SQUARE_OUT_W-1:0] out_square,
    output logic        [   VAR_OUT_W-1:0] out_variance,
    output logic signed [        MU_W-1:0] out_mu,
    output logic        [             2:0] out_axis_bits
);

  localparam int unsigned MEAN_PROD_W = TABLE_W + MEAN_IN_W;
  localparam int unsigned SQUARE_PROD_W = TABLE_W + SQUARE_IN_W;
  localparam int unsigned VAR_PROD_W = TABLE_W + VAR_IN_W;
  localparam int unsigned SUM_W = SQUARE_PROD_W + 1;
  localparam int unsigned ROUNDED_W = MEAN_PROD_W + 1 - 15;  // signed t E >> 15
  localparam int unsigned FRAC = 15;

  logic        [  MEAN_PROD_W-1:0] mean_prod;
  logic        [SQUARE_PROD_W-1:0] square_prod;
  logic        [   VAR_PROD_W-1:0] var_prod;
  logic                            negative_q;
  logic        [  SQUARE_IN_W-1:0] square_q;
  logic        [     VAR_IN_W-1:0] variance_q;
  logic signed [         MU_W-1:0] mu_q;
  logic        [              2:0] axis_bits_q;

  logic signed [    MEAN_PROD_W:0] signed_prod;
  logic signed [    ROUNDED_W-1:0] prod_high;
  logic                            round_carry;
  logic signed [         MU_W-1:0] mean_step;  // a_p
  logic signed [         MU_W-1:0] axis_mu;  // -a_p
  logic signed [ SQUARE_OUT_W-1:0] square_sum;
  logic        [        SUM_W-1:0] var_sum;

  // PRODUCTS
  always_ff @(posedge clk) begin
    mean_prod   <= in_tanh * in_mean;
    square_prod <= in_sech2 * in_square;
    var_prod    <= in_tanh2 * in_variance;
    negative_q  <= in_negative;
    square_q    <= in_square;
    variance_q  <= in_variance;
    mu_q        <= in_mu;
    axis_bits_q <= in_axis_bits;
  end

  // SIGNED ROUNDING
  // A negative t is applied as the complement of the product with a carry into the kept bits,
  // so that the sign and the rounding share the one adder of each result.
  assign signed_prod = {negative_q, mean_prod ^ {MEAN_PROD_W{negative_q}}};
  assign prod_high = ROUNDED_W'(signed_prod >>> FRAC);
  assign round_carry = negative_q ? (!mean_prod[FRAC-1] || mean_prod[FRAC-2:0] == '0)
                                  : mean_prod[FRAC-1];

  // SUMS
  assign mean_step = MU_W'(prod_high) + MU_W'(round_carry);
  assign axis_mu = ~MU_W'(prod_high) + MU_W'(!round_carry);
  assign square_sum = SQUARE_OUT_W'(square_q) + (SQUARE_OUT_W'(1) << (2 * STEP + 15))
                    + (SQUARE_OUT_W'(prod_high) <<< (STEP + 1))
                    + (SQUARE_OUT_W'(round_carry) << (STEP + 1));
  assign var_sum = SUM_W'(square_prod) + SUM_W'(var_prod) + (SUM_W'(1) << (FRAC - 1));

  always_ff @(posedge clk) begin
    out_mean <= MEAN_OUT_W'(mean_step + (MU_W'(1) << (STEP + 15)));
    out_square <= SQUARE_OUT_W'(square_sum);
    out_variance  <= (axis_bits_q >= 3'(STEP)) ? VAR_OUT_W'(var_sum >> FRAC) : VAR_OUT_W'(variance_q);
    out_mu <= (axis_bits_q == 3'(STEP)) ? axis_mu : mu_q;
    out_axis_bits <= axis_bits_q;
  end

endmodule
