// Pipelined 4x4 complex matrix add unit with exponent alignment and block normalization.
module gmd_cmat_add
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  cmat_t in_a,
    input  conj_t in_a_conj,
    input  mexp_t in_a_x,
    input  logic  in_a_neg,
    input  cmat_t in_b,
    input  conj_t in_b_conj,
    input  mexp_t in_b_x,
    input  logic  in_b_neg,
    output cmat_t out_mat,
    output mexp_t out_x
);

  localparam int unsigned SHIFT_W = $clog2(ALIGN_MAX + 1);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [INV_MANT_W:0] wide_t;  // holds a negated mantissa
  typedef logic [SHIFT_W-1:0] shift_t;

  // OPERAND REGISTERS
  cmat_t a_q;
  cmat_t b_q;
  conj_t a_conj_q;
  conj_t b_conj_q;
  mexp_t a_x_q;
  mexp_t b_x_q;
  logic  a_neg_q;
  logic  b_neg_q;

  always_ff @(posedge clk) begin
    a_q      <= in_a;
    b_q      <= in_b;
    a_conj_q <= in_a_conj;
    b_conj_q <= in_b_conj;
    a_x_q    <= in_a_x;
    b_x_q    <= in_b_x;
    a_neg_q  <= in_a_neg;
    b_neg_q  <= in_b_neg;
  end

  // EXPONENT COMPARE
  localparam logic [INV_EXP_W:0] GAP_MAX = (INV_EXP_W + 1)'(ALIGN_MAX);
  localparam weight_t MANT_FRAC = weight_t'(INV_FRAC);

  function automatic shift_t align_shift(input mexp_t larger, input mexp_t own);
    logic [INV_EXP_W:0] gap;
    gap = (INV_EXP_W + 1)'(larger) - (INV_EXP_W + 1)'(own);
    return (gap > GAP_MAX) ? shift_t'(ALIGN_MAX) : shift_t'(gap);
  endfunction

  // Conjugation comes before the alignment, because a floor shift does not commute with negation.
  mexp_t  x_e;
  shift_t a_shift_e;
  shift_t b_shift_e;
  wide_t  a_e       [2*CELLS];
  wide_t  b_e       [2*CELLS];
  logic   a_neg_e;
  logic   b_neg_e;

  always_ff @(posedge clk) begin
    if (a_x_q >= b_x_q) begin
      x_e       <= a_x_q;
      a_shift_e <= '0;
      b_shift_e <= align_shift(a_x_q, b_x_q);
    end else begin
      x_e       <= b_x_q;
      a_shift_e <= align_shift(b_x_q, a_x_q);
      b_shift_e <= '0;
    end
    for (int unsigned c = 0; c < CELLS; c++) begin
      a_e[2*c]   <= wide_t'(a_q[c].re);
      b_e[2*c]   <= wide_t'(b_q[c].re);
      a_e[2*c+1] <= a_conj_q[c] ? -wide_t'(a_q[c].im) : wide_t'(a_q[c].im);
      b_e[2*c+1] <= b_conj_q[c] ? -wide_t'(b_q[c].im) : wide_t'(b_q[c].im);
    end
    a_neg_e <= a_neg_q;
    b_neg_e <= b_neg_q;
  end

  // ALIGNMENT
  wide_t a_al[2*CELLS];
  wide_t b_al[2*CELLS];
  logic a_neg_al;
  logic b_neg_al;
  mexp_t x_al;

  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < 2 * CELLS; n++) begin
      a_al[n] <= a_e[n] >>> a_shift_e;
      b_al[n] <= b_e[n] >>> b_shift_e;
    end
    a_neg_al <= a_neg_e;
    b_neg_al <= b_neg_e;
    x_al     <= x_e;
  end

  // SUM
  function automatic sum_t signed_term(input wide_t value, input logic negate);
    return negate ? -sum_t'(value) : sum_t'(value);
  endfunction

  logic    [2*CELLS-1:0][SUM_W-1:0] sum_q;
  weight_t                          weight_q;

  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < 2 * CELLS; n++) begin
      sum_q[n] <= signed_term(a_al[n], a_neg_al) + signed_term(b_al[n], b_neg_al);
    end
    weight_q <= weight_t'(x_al) - MANT_FRAC;
  end

  // NORMALIZATION
  logic [2*CELLS-1:0][INV_MANT_W-1:0] mant;
  logic                               unused_en;

  gmd_cmat_norm #(
      .N     (2 * CELLS),
      .IN_W  (SUM_W),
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
      .in_weight(weight_q),
      .out_en   (unused_en),
      .out_mant (mant),
      .out_x    (out_x)
  );

  assign out_mat = cmat_t'(mant);

endmodule
