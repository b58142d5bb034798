// Metric term of one layer of a SIC lane and its cancellation from the layers below.
module gmd_sic_layer
  import gmd_drsd_pkg::*;
  import gmd_sic_pkg::*;
#(
    parameter  int unsigned LAYER = 3,
    localparam int unsigned BELOW = (LAYER > 0) ? LAYER : 1
) (
    input  logic                     clk,
    input  point_t                   in_x,      // level of this layer
    input  logic                     in_used,
    input  t_cplx_t      [  LAYER:0] in_part,   // t of this layer on top, partial sums below
    input  mult_table_t              in_g,
    input  mu_table_t                in_mu,     // 3 cycles after the inputs
    input  prior_table_t             in_prior,  // 3 cycles after the inputs
    // Layer 0 has no layer below it, so its rho input is left unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmult_table_t [BELOW-1:0] in_rho,    // rho of layer k with this one
    /* verilator lint_on UNUSEDSIGNAL */
    input  aug_metric_t              in_d,      // running D', 3 cycles after the inputs
    output t_cplx_t      [BELOW-1:0] out_part,  // 2 cycles after the inputs
    output aug_metric_t              out_d      // 6 cycles after the inputs
);

  localparam int unsigned SQ_ROUND = 1 << (SQ_SHIFT - 1);
  localparam logic signed [T_W:0] E_MAX = (T_W + 1)'((1 << (E_W - 1)) - 1);
  localparam logic signed [T_W:0] E_MIN = -(T_W + 1)'(1 << (E_W - 1));

  typedef logic signed [CPROD_W-1:0] cprod_t;
  typedef logic [SQ_W-2:0] square_t;

  function automatic logic signed [E_W-1:0] saturate_e(input logic signed [T_W:0] value);
    if (value > E_MAX) return E_MAX[E_W-1:0];
    if (value < E_MIN) return E_MIN[E_W-1:0];
    return value[E_W-1:0];
  endfunction

  mult_t                      gx_re;
  mult_t                      gx_im;
  point_t                     x_q        [1:3];
  logic        [MU_SUM_W-1:0] mu_sum;
  logic                       used_q     [1:5];
  t_cplx_t     [     LAYER:0] part_q1;

  logic signed [     E_W-1:0] e_re;
  logic signed [     E_W-1:0] e_im;
  square_t                    e_re_sq;
  square_t                    e_im_sq;
  square_t                    square_re;
  square_t                    square_im;
  logic        [    SQ_W-1:0] square_sum;
  metric_t                    term;
  logic signed [PRIOR_PAIR_W-1:0] prior_pair;
  aug_metric_t                d_q        [4:5];

  // PRODUCTS
  always_ff @(posedge clk) begin
    gx_re     <= level_product(in_g, in_x.i);
    gx_im     <= level_product(in_g, in_x.q);
    x_q[1]    <= in_x;
    used_q[1] <= in_used;
    part_q1   <= in_part;
  end

  if (LAYER > 0) begin : g_cancel
    cprod_t prod_re[LAYER];
    cprod_t prod_im[LAYER];

    // rho x, a complex product
    always_ff @(posedge clk) begin
      for (int k = 0; k < LAYER; k++) begin
        prod_re[k] <= CPROD_W'(level_product(
            in_rho[k].re, in_x.i
        )) - CPROD_W'(level_product(
            in_rho[k].im, in_x.q
        ));
        prod_im[k] <= CPROD_W'(level_product(
            in_rho[k].re, in_x.q
        )) + CPROD_W'(level_product(
            in_rho[k].im, in_x.i
        ));
      end
    end

    // PARTIAL SUMS
    always_ff @(posedge clk) begin
      for (int k = 0; k < LAYER; k++) begin
        out_part[k].re <= part_q1[k].re - T_W'(prod_re[k]);
        out_part[k].im <= part_q1[k].im - T_W'(prod_im[k]);
      end
    end
  end else begin : g_bottom
    assign out_part = '0;
  end

  // ERROR
  always_ff @(posedge clk) begin
    e_re      <= saturate_e((T_W + 1)'(part_q1[LAYER].re) - (T_W + 1)'(gx_re));
    e_im      <= saturate_e((T_W + 1)'(part_q1[LAYER].im) - (T_W + 1)'(gx_im));
    x_q[2]    <= x_q[1];
    used_q[2] <= used_q[1];
  end

  // SQUARES
  assign e_re_sq = e_re * e_re;
  assign e_im_sq = e_im * e_im;

  always_ff @(posedge clk) begin
    square_re <= e_re_sq;
    square_im <= e_im_sq;
    x_q[3]    <= x_q[2];
    used_q[3] <= used_q[2];
  end

  // SQUARE SUM
  always_ff @(posedge clk) begin
    square_sum <= SQ_W'(square_re) + SQ_W'(square_im) + SQ_W'(SQ_ROUND);
    mu_sum <= MU_SUM_W'(level_square(in_mu, x_q[3].i)) + MU_SUM_W'(level_square(in_mu, x_q[3].q));
    used_q[4] <= used_q[3];
    d_q[4] <= in_d;
  end

  // PRIOR PAIR
  // The level's prior terms of both axes, selected and summed in one stage like mu (x_I^2 + x_Q^2).
  // A zero level, as on an unused layer, selects nothing.
  always_ff @(posedge clk) begin
    prior_pair <= PRIOR_PAIR_W'(level_prior(in_prior.re, x_q[3].i))
                  + PRIOR_PAIR_W'(level_prior(in_prior.im, x_q[3].q));
  end

  // TERM
  always_ff @(posedge clk) begin
    term      <= metric_t'(square_sum >> SQ_SHIFT) - metric_t'(mu_sum);
    used_q[5] <= used_q[4];
    d_q[5]    <= d_q[4] + DP_W'(prior_pair);
  end

  // RUNNING D
  always_ff @(posedge clk) begin
    out_d <= used_q[5] ? d_q[5] + DP_W'(term) : d_q[5];
  end

endmodule
