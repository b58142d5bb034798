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
  localparam int unsigned PAIR_W = REAL_W + 2;

  typedef logic signed [REAL_W-1:0] real_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] sum_t;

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

  // REAL PRODUCTS
  real_t   rr_q[DIM][DIM][DIM];
  real_t   ii_q[DIM][DIM][DIM];
  real_t   ri_q[DIM][DIM][DIM];
  real_t   ir_q[DIM][DIM][DIM];
  logic    a_flip_q[DIM][DIM][DIM];
  logic    b_flip_q[DIM][DIM][DIM];
  weight_t weight_p;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned k = 0; k < DIM; k++) begin
          rr_q[i][j][k] <= a_q[mat_index(i, k)].re * b_q[mat_index(k, j)].re;
          ii_q[i][j][k] <= a_q[mat_index(i, k)].im * b_q[mat_index(k, j)].im;
          ri_q[i][j][k] <= a_q[mat_index(i, k)].re * b_q[mat_index(k, j)].im;
          ir_q[i][j][k] <= a_q[mat_index(i, k)].im * b_q[mat_index(k, j)].re;
          a_flip_q[i][j][k] <= a_conj_q[mat_index(i, k)];
          b_flip_q[i][j][k] <= b_conj_q[mat_index(k, j)];
        end
      end
    end
    weight_p <= weight_q;
  end

  // COMPLEX PRODUCTS
  // Conjugation flips the sign of the imaginary products instead of negating an operand.
  term_t re_q[DIM][DIM][DIM];
  term_t im_q[DIM][DIM][DIM];
  weight_t weight_c;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned k = 0; k < DIM; k++) begin
          if (a_flip_q[i][j][k] == b_flip_q[i][j][k])
            re_q[i][j][k] <= term_t'(rr_q[i][j][k]) - term_t'(ii_q[i][j][k]);
          else re_q[i][j][k] <= term_t'(rr_q[i][j][k]) + term_t'(ii_q[i][j][k]);
          case ({
            a_flip_q[i][j][k], b_flip_q[i][j][k]
          })
            2'b00:   im_q[i][j][k] <= term_t'(ri_q[i][j][k]) + term_t'(ir_q[i][j][k]);
            2'b01:   im_q[i][j][k] <= term_t'(ir_q[i][j][k]) - term_t'(ri_q[i][j][k]);
            2'b10:   im_q[i][j][k] <= term_t'(ri_q[i][j][k]) - term_t'(ir_q[i][j][k]);
            default: im_q[i][j][k] <= -(term_t'(ri_q[i][j][k]) + term_t'(ir_q[i][j][k]));
          endcase
        end
      end
    end
    weight_c <= weight_p;
  end

  // PAIR SUMS
  pair_t   re_pair_q[DIM][DIM][2];
  pair_t   im_pair_q[DIM][DIM][2];
  weight_t weight_s;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          re_pair_q[i][j][h] <= pair_t'(re_q[i][j][2*h]) + pair_t'(re_q[i][j][2*h+1]);
          im_pair_q[i][j][h] <= pair_t'(im_q[i][j][2*h]) + pair_t'(im_q[i][j][2*h+1]);
        end
      end
    end
    weight_s <= weight_c;
  end

  // FINAL SUMS
  logic    [2*CELLS-1:0][PROD_W-1:0] sum_q;
  weight_t                           weight_f;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        sum_q[2*mat_index(i, j)]   <= sum_t'(re_pair_q[i][j][0]) + sum_t'(re_pair_q[i][j][1]);
        sum_q[2*mat_index(i, j)+1] <= sum_t'(im_pair_q[i][j][0]) + sum_t'(im_pair_q[i][j][1]);
      end
    end
    weight_f <= weight_s;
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
