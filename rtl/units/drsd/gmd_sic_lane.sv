// One SIC lane: the metric D of one soft-layer candidate, or one pair, by back-substitution.
module gmd_sic_lane
  import gmd_drsd_pkg::*;
  import gmd_sic_pkg::*;
(
    input  logic                         clk,
    input  point_t                       in_cand,       // input cycle
    input  point_t                       in_cand2,      // input cycle, layer 2 in pair mode
    input  z_cplx_t      [   LAYERS-1:0] in_z,          // cycle SOFT_CYCLE
    input  logic                         in_soft_used,  // cycle SOFT_CYCLE
    input  mult_table_t  [   LAYERS-1:0] in_g,          // layer i in layer_cycle(i)
    input  mu_table_t    [   LAYERS-1:0] in_mu,         // layer i in layer_cycle(i) + 3
    input  prior_table_t [   LAYERS-1:0] in_prior,      // layer i in layer_cycle(i) + 3
    input  cmult_table_t [OFF_PAIRS-1:0] in_rho,        // pair (k, i) in layer_cycle(i)
    input  slicer_t      [   LAYERS-2:0] in_slicer,     // layer i in layer_cycle(i) - 1
    input  logic                         in_pair,       // layer_cycle(2) - 1
    output aug_metric_t                  out_metric     // cycle SIC_LATENCY
);

  localparam int unsigned SECOND_HELD = layer_cycle(LAYERS - 2) - 1;

  point_t                   cand_q   [          1:2];
  point_t                   cand2_q  [1:SECOND_HELD];
  t_cplx_t     [LAYERS-1:0] z_part;

  t_cplx_t     [       2:0] part_3;
  t_cplx_t     [       1:0] part_2;
  t_cplx_t     [       0:0] part_1;
  aug_metric_t              d_3;
  aug_metric_t              d_2;
  aug_metric_t              d_1;

  point_t                   x_2;
  point_t                   x_1;
  point_t                   x_0;
  logic                     used_2;
  logic                     used_1;
  logic                     used_0;
  t_cplx_t     [       2:0] part_2_q;
  t_cplx_t     [       1:0] part_1_q;
  t_cplx_t     [       0:0] part_0_q;

  // CANDIDATE
  always_ff @(posedge clk) begin
    cand_q[1] <= in_cand;
    cand_q[2] <= cand_q[1];
  end

  always_ff @(posedge clk) begin
    cand2_q[1] <= in_cand2;
    for (int stage = 2; stage <= SECOND_HELD; stage++) cand2_q[stage] <= cand2_q[stage-1];
  end

  always_comb begin
    for (int k = 0; k < LAYERS; k++) begin
      z_part[k].re = T_W'(in_z[k].re);
      z_part[k].im = T_W'(in_z[k].im);
    end
  end

  // LAYER 3, SOFT
  gmd_sic_layer #(
      .LAYER(3)
  ) u_layer_3 (
      .clk     (clk),
      .in_x    (cand_q[2]),
      .in_used (in_soft_used),
      .in_part (z_part),
      .in_g    (in_g[3]),
      .in_mu   (in_mu[3]),
      .in_prior(in_prior[3]),
      .in_rho  ({in_rho[pair_index(2, 3)], in_rho[pair_index(1, 3)], in_rho[pair_index(0, 3)]}),
      .in_d    ('0),
      .out_part(part_3),
      .out_d   (d_3)
  );

  // LAYER 2
  always_ff @(posedge clk) begin
    if (in_pair) begin
      x_2 <= cand2_q[SECOND_HELD];
    end else begin
      x_2.i <= slice_axis(part_3[2].re, in_slicer[2]);
      x_2.q <= slice_axis(part_3[2].im, in_slicer[2]);
    end
    used_2   <= in_slicer[2].used;
    part_2_q <= part_3;
  end

  gmd_sic_layer #(
      .LAYER(2)
  ) u_layer_2 (
      .clk     (clk),
      .in_x    (x_2),
      .in_used (used_2),
      .in_part (part_2_q),
      .in_g    (in_g[2]),
      .in_mu   (in_mu[2]),
      .in_prior(in_prior[2]),
      .in_rho  ({in_rho[pair_index(1, 2)], in_rho[pair_index(0, 2)]}),
      .in_d    (d_3),
      .out_part(part_2),
      .out_d   (d_2)
  );

  // LAYER 1
  always_ff @(posedge clk) begin
    x_1.i    <= slice_axis(part_2[1].re, in_slicer[1]);
    x_1.q    <= slice_axis(part_2[1].im, in_slicer[1]);
    used_1   <= in_slicer[1].used;
    part_1_q <= part_2;
  end

  gmd_sic_layer #(
      .LAYER(1)
  ) u_layer_1 (
      .clk     (clk),
      .in_x    (x_1),
      .in_used (used_1),
      .in_part (part_1_q),
      .in_g    (in_g[1]),
      .in_mu   (in_mu[1]),
      .in_prior(in_prior[1]),
      .in_rho  (in_rho[pair_index(0, 1)]),
      .in_d    (d_2),
      .out_part(part_1),
      .out_d   (d_1)
  );

  // LAYER 0
  always_ff @(posedge clk) begin
    x_0.i    <= slice_axis(part_1[0].re, in_slicer[0]);
    x_0.q    <= slice_axis(part_1[0].im, in_slicer[0]);
    used_0   <= in_slicer[0].used;
    part_0_q <= part_1;
  end

  // The bottom layer cancels into nothing, so its partial-sum output stays open.
  /* verilator lint_off PINCONNECTEMPTY */
  gmd_sic_layer #(
      .LAYER(0)
  ) u_layer_0 (
      .clk     (clk),
      .in_x    (x_0),
      .in_used (used_0),
      .in_part (part_0_q),
      .in_g    (in_g[0]),
      .in_mu   (in_mu[0]),
      .in_prior(in_prior[0]),
      .in_rho  ('0),
      .in_d    (d_1),
      .out_part(),
      .out_d   (out_metric)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
