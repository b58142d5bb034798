// Pipelined 4x4 complex matrix multiply unit with block normalization.
module gmd_cmat_mul
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  cmat_t in_a,
    input  conj_t in_a_conj,
    input  mexp_t in_a_x,
    input  cmat_t in_b,
    input  conj_t in_b_conj,
    input  mexp_t in_b_x,
    output cmat_t out_mat,
    output mexp_t out_x
);

  localparam int unsigned REAL_W = 2 * INV_MANT_W;
  localparam int unsigned TERM_W = REAL_W + 1;
  localparam int unsigned B_LOW_W = INV_MANT_W / 2;
  localparam int unsigned B_HIGH_W = INV_MANT_W - B_LOW_W;
  localparam int unsigned LOW_PART_W = INV_MANT_W + B_LOW_W + 1;
  localparam int unsigned HIGH_PART_W = INV_MANT_W + B_HIGH_W;
  localparam int unsigned SIGN_GROUPS = 4;  // register copies of each sign, one per bit group
  localparam int unsigned GROUP_W = (TERM_W + SIGN_GROUPS - 1) / SIGN_GROUPS;

  typedef logic signed [REAL_W-1:0] real_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [LOW_PART_W-1:0] low_part_t;
  typedef logic signed [HIGH_PART_W-1:0] high_part_t;
  typedef logic signed [PROD_W-1:0] sum_t;
  typedef logic [SIGN_GROUPS-1:0] sign_t;

  localparam weight_t PRODUCT_FRAC = weight_t'(2 * INV_FRAC);

  // OPERAND REGISTERS
  cmat_t   a_q;
  cmat_t   b_q;
  conj_t   a_conj_q;
  conj_t   b_conj_q;
  weight_t weight_q;

  always_ff @(posedge clk) begin
    a_q      <= in_a;
    b_q      <= in_b;
    a_conj_q <= in_a_conj;
    b_conj_q <= in_b_conj;
    weight_q <= weight_t'(in_a_x) + weight_t'(in_b_x) - PRODUCT_FRAC;
  end

  // PART PRODUCTS
  // Each real product is taken as two products by the halves of the b component, because the
  // full 24 x 24 product did not fit one cycle. The pair sums share one stage with the final
  // sum, so the latency is unchanged.
  function automatic low_part_t low_product(input mant_t a, input logic [B_LOW_W-1:0] b_low);
    return low_part_t'(a) * $signed({1'b0, b_low});
  endfunction

  function automatic high_part_t high_product(input mant_t a,
                                              input logic signed [B_HIGH_W-1:0] b_high);
    return high_part_t'(a) * high_part_t'(b_high);
  endfunction

  low_part_t  rr_low_q [DIM][DIM][DIM];
  low_part_t  ii_low_q [DIM][DIM][DIM];
  low_part_t  ri_low_q [DIM][DIM][DIM];
  low_part_t  ir_low_q [DIM][DIM][DIM];
  high_part_t rr_high_q[DIM][DIM][DIM];
  high_part_t ii_high_q[DIM][DIM][DIM];
  high_part_t ri_high_q[DIM][DIM][DIM];
  high_part_t ir_high_q[DIM][DIM][DIM];
  logic       a_flip_q [DIM][DIM][DIM];
  logic       b_flip_q [DIM][DIM][DIM];
  weight_t    weight_p;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned k = 0; k < DIM; k++) begin
          cmant_t a;
          cmant_t b;
          a = a_q[mat_index(i, k)];
          b = b_q[mat_index(k, j)];
          rr_low_q[i][j][k]  <= low_product(a.re, b.re[B_LOW_W-1:0]);
          ii_low_q[i][j][k]  <= low_product(a.im, b.im[B_LOW_W-1:0]);
          ri_low_q[i][j][k]  <= low_product(a.re, b.im[B_LOW_W-1:0]);
          ir_low_q[i][j][k]  <= low_product(a.im, b.re[B_LOW_W-1:0]);
          rr_high_q[i][j][k] <= high_product(a.re, b.re[INV_MANT_W-1:B_LOW_W]);
          ii_high_q[i][j][k] <= high_product(a.im, b.im[INV_MANT_W-1:B_LOW_W]);
          ri_high_q[i][j][k] <= high_product(a.re, b.im[INV_MANT_W-1:B_LOW_W]);
          ir_high_q[i][j][k] <= high_product(a.im, b.re[INV_MANT_W-1:B_LOW_W]);
          a_flip_q[i][j][k]  <= a_conj_q[mat_index(i, k)];
          b_flip_q[i][j][k]  <= b_conj_q[mat_index(k, j)];
        end
      end
    end
    weight_p <= weight_q;
  end

  // REAL PRODUCTS
  // Conjugation flips the sign of the imaginary products instead of negating an operand.
  // The signs are registered here in one copy per bit group of the complex sums, which
  // keeps each copy to a few loads.
  function automatic real_t part_sum(input high_part_t high, input low_part_t low);
    return (real_t'(high) <<< B_LOW_W) + real_t'(low);
  endfunction

  real_t   rr_q       [DIM][DIM][DIM];
  real_t   ii_q       [DIM][DIM][DIM];
  real_t   ri_q       [DIM][DIM][DIM];
  real_t   ir_q       [DIM][DIM][DIM];
  sign_t   ii_negate_q[DIM][DIM][DIM];
  sign_t   ri_negate_q[DIM][DIM][DIM];
  sign_t   ir_negate_q[DIM][DIM][DIM];
  weight_t weight_r;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned k = 0; k < DIM; k++) begin
          rr_q[i][j][k]        <= part_sum(rr_high_q[i][j][k], rr_low_q[i][j][k]);
          ii_q[i][j][k]        <= part_sum(ii_high_q[i][j][k], ii_low_q[i][j][k]);
          ri_q[i][j][k]        <= part_sum(ri_high_q[i][j][k], ri_low_q[i][j][k]);
          ir_q[i][j][k]        <= part_sum(ir_high_q[i][j][k], ir_low_q[i][j][k]);
          ii_negate_q[i][j][k] <= {SIGN_GROUPS{a_flip_q[i][j][k] == b_flip_q[i][j][k]}};
          ri_negate_q[i][j][k] <= {SIGN_GROUPS{b_flip_q[i][j][k]}};
          ir_negate_q[i][j][k] <= {SIGN_GROUPS{a_flip_q[i][j][k]}};
        end
      end
    end
    weight_r <= weight_p;
  end

  // COMPLEX PRODUCTS
  // re = rr -+ ii and im = +-ri +- ir, each negation as an inverted term plus one.
  function automatic term_t signed_term(input real_t value, input sign_t negate);
    term_t term;
    term = term_t'(value);
    for (int unsigned b = 0; b < TERM_W; b++) term[b] = term[b] ^ negate[b/GROUP_W];
    return term;
  endfunction

  term_t   re_q[DIM][DIM][DIM];
  term_t   im_q[DIM][DIM][DIM];
  weight_t weight_c;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned k = 0; k < DIM; k++) begin
          re_q[i][j][k] <= term_t'(rr_q[i][j][k])
              + signed_term(ii_q[i][j][k], ii_negate_q[i][j][k])
              + term_t'(ii_negate_q[i][j][k][0]);
          im_q[i][j][k] <= signed_term(ri_q[i][j][k], ri_negate_q[i][j][k])
              + signed_term(ir_q[i][j][k], ir_negate_q[i][j][k])
              + term_t'(ri_negate_q[i][j][k][0]) + term_t'(ir_negate_q[i][j][k][0]);
        end
      end
    end
    weight_c <= weight_r;
  end

  // FINAL SUMS
  logic    [2*CELLS-1:0][PROD_W-1:0] sum_q;
  weight_t                           weight_f;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        sum_t re_sum;
        sum_t im_sum;
        re_sum = '0;
        im_sum = '0;
        for (int unsigned k = 0; k < DIM; k++) begin
          re_sum += sum_t'(re_q[i][j][k]);
          im_sum += sum_t'(im_q[i][j][k]);
        end
        sum_q[2*mat_index(i, j)]   <= re_sum;
        sum_q[2*mat_index(i, j)+1] <= im_sum;
      end
    end
    weight_f <= weight_c;
  end

  // NORMALIZATION
  logic [2*CELLS-1:0][INV_MANT_W-1:0] mant;
  logic                               unused_en;

  gmd_cmat_norm #(
      .N     (2 * CELLS),
      .IN_W  (PROD_W),
      .OUT_W (INV_MANT_W),
      .TARGET(INV_FRAC),
      .X_W   (INV_EXP_W),
      .X_MIN (MEXP_MIN),
      .X_MAX (MEXP_MAX),
      .X_ZERO(MEXP_MIN)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_en    (1'b1),
      .in_comp  (sum_q),
      .in_weight(weight_f),
      .out_en   (unused_en),
      .out_mant (mant),
      .out_x    (out_x)
  );

  assign out_mat = cmat_t'(mant);

endmodule
