// Coefficient tables that every SIC lane of a rotation shares.
module gmd_sic_coef
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_sic_pkg::*;
(
    input  logic                         clk,
    // The rotation index, flags and 1 / lambda travel in the array's sideband instead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rot_t                         in_rot,         // input cycle
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         in_pair,        // input cycle
    output z_cplx_t      [   LAYERS-1:0] out_z,          // cycle SOFT_CYCLE
    output logic                         out_soft_used,  // cycle SOFT_CYCLE
    output mult_table_t  [   LAYERS-1:0] out_g,          // layer i in layer_cycle(i)
    output mu_table_t    [   LAYERS-1:0] out_mu,         // layer i in layer_cycle(i) + 3
    output cmult_table_t [OFF_PAIRS-1:0] out_rho,        // pair (k, i) in layer_cycle(i)
    output slicer_t      [   LAYERS-2:0] out_slicer,     // layer i in layer_cycle(i) - 1
    output prior_table_t [   LAYERS-1:0] out_prior,      // layer i in layer_cycle(i) + 3
    output logic                         out_pair        // layer_cycle(2) - 1
);

  // mu joins a layer 3 cycles after its other tables, when the lane forms its term.
  localparam int unsigned MU_LAG = 3;

  localparam int unsigned SCALE_HALF = F_W / 2;
  localparam int unsigned HALF_PROD_W = LLR_W + SCALE_HALF + 1;
  localparam int unsigned FULL_PROD_W = HALF_PROD_W + SCALE_HALF + 1;
  localparam int unsigned ROUNDED_W = FULL_PROD_W - A_SHIFT;
  localparam logic signed [ROUNDED_W-1:0] A_MAX = ROUNDED_W'((64'(1) << (A_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] A_MIN = -ROUNDED_W'(64'(1) << (A_W - 1));

  typedef logic signed [A_W-1:0] a_t;
  typedef logic signed [A_W:0] a_sum_t;

  function automatic a_t saturate_a(input logic signed [ROUNDED_W-1:0] value);
    if (value > A_MAX) return A_MAX[A_W-1:0];
    if (value < A_MIN) return A_MIN[A_W-1:0];
    return value[A_W-1:0];
  endfunction

  z_cplx_t [LAYERS-1:0] z_q1;
  logic    [   F_W-1:0] layer_scale[LAYERS];  // f at the start of each layer's prior table

  // PAIR FLAG
  // In pair mode layer 2 holds the second soft stream, and the lanes take its level as given
  // instead of slicing it.
  localparam int unsigned PAIR_HELD = layer_cycle(LAYERS - 2) - 1;

  logic pair_q[1:PAIR_HELD];

  always_ff @(posedge clk) begin
    pair_q[1] <= in_pair;
    for (int stage = 2; stage <= PAIR_HELD; stage++) pair_q[stage] <= pair_q[stage-1];
  end

  assign out_pair = pair_q[PAIR_HELD];

  // Z
  always_ff @(posedge clk) begin
    z_q1  <= in_rot.z;
    out_z <= z_q1;
  end

  for (genvar i = 0; i < LAYERS; i++) begin : g_layer
    localparam int unsigned TABLE_CYCLE = layer_cycle(i);
    localparam int unsigned HELD = TABLE_CYCLE - 1;  // raw copies before the tables
    localparam int unsigned MU_HELD = HELD + MU_LAG;

    coef_t                  g_q      [   1:HELD];
    logic        [MU_W-1:0] mu_q     [1:MU_HELD];
    mult_table_t            g_table;
    mu_table_t              mu_table;

    // RAW DELAY
    always_ff @(posedge clk) begin
      g_q[1]  <= in_rot.g[i];
      mu_q[1] <= in_rot.mu[i];
      for (int stage = 2; stage <= HELD; stage++) g_q[stage] <= g_q[stage-1];
      for (int stage = 2; stage <= MU_HELD; stage++) mu_q[stage] <= mu_q[stage-1];
    end

    // PRODUCT TABLES
    always_ff @(posedge clk) begin
      g_table  <= odd_multiples(g_q[HELD]);
      mu_table <= square_multiples(mu_q[MU_HELD]);
    end

    assign out_g[i]  = g_table;
    assign out_mu[i] = mu_table;

    // RHO TABLES
    for (genvar k = 0; k < i; k++) begin : g_pair
      coef_cplx_t   rho_q     [1:HELD];
      cmult_table_t rho_table;

      always_ff @(posedge clk) begin
        rho_q[1] <= in_rot.rho[pair_index(k, i)];
        for (int stage = 2; stage <= HELD; stage++) rho_q[stage] <= rho_q[stage-1];
      end

      always_ff @(posedge clk) begin
        rho_table.re <= odd_multiples(rho_q[HELD].re);
        rho_table.im <= odd_multiples(rho_q[HELD].im);
      end

      assign out_rho[pair_index(k, i)] = rho_table;
    end

    // PRIOR TABLES
    // A layer's table is built in PRIOR_BUILD cycles from L_A and f held until then. The hold
    // of f is chained from the layer above, which starts LAYER_STEP cycles earlier.
    localparam int unsigned PRIOR_HELD = TABLE_CYCLE + MU_LAG - PRIOR_BUILD;

    slot_prior_t                    prior_held;
    logic         [      QAM_W-1:0] qam_held;
    logic                           used_held;
    logic         [            1:0] axis_bits;
    logic signed  [      LLR_W-1:0] prior_axis  [  2] [PRIOR_AXIS_BITS];
    logic         [            1:0] bits_q      [1:3];
    logic signed  [HALF_PROD_W-1:0] part_lo     [  2] [PRIOR_AXIS_BITS];
    logic signed  [HALF_PROD_W-1:0] part_hi     [  2] [PRIOR_AXIS_BITS];
    logic signed  [  ROUNDED_W-1:0] rounded     [  2] [PRIOR_AXIS_BITS];
    a_t                             a_value     [  2] [PRIOR_AXIS_BITS];
    a_t                             a_single    [  2] [PRIOR_AXIS_BITS];
    a_sum_t                         a_01        [  2];
    a_sum_t                         a_02        [  2];
    a_sum_t                         a_12        [  2];
    prior_table_t                   prior_table;

    if (PRIOR_HELD == 0) begin : g_prior_now
      assign layer_scale[i] = in_rot.prior_scale;
      assign prior_held     = in_rot.prior[i];
      assign qam_held       = in_rot.layer_qam[i];
      assign used_held      = in_rot.layer_used[i];
    end else begin : g_prior_wait
      logic        [  F_W-1:0] scale_q[1:LAYER_STEP];
      slot_prior_t             prior_q[1:PRIOR_HELD];
      logic        [QAM_W-1:0] qam_q  [1:PRIOR_HELD];
      logic                    used_q [1:PRIOR_HELD];

      always_ff @(posedge clk) begin
        scale_q[1] <= layer_scale[i+1];
        prior_q[1] <= in_rot.prior[i];
        qam_q[1]   <= in_rot.layer_qam[i];
        used_q[1]  <= in_rot.layer_used[i];
        for (int stage = 2; stage <= LAYER_STEP; stage++) scale_q[stage] <= scale_q[stage-1];
        for (int stage = 2; stage <= PRIOR_HELD; stage++) begin
          prior_q[stage] <= prior_q[stage-1];
          qam_q[stage]   <= qam_q[stage-1];
          used_q[stage]  <= used_q[stage-1];
        end
      end

      assign layer_scale[i] = scale_q[LAYER_STEP];
      assign prior_held     = prior_q[PRIOR_HELD];
      assign qam_held       = qam_q[PRIOR_HELD];
      assign used_held      = used_q[PRIOR_HELD];
    end

    // Bits 0 to c - 1 of each axis, MSB first, zero past c. An unused layer gets an empty
    // table, because the soft layer selects with the candidate even when it is unused.
    assign axis_bits = (used_held && qam_held >= QAM_W'(1) && qam_held <= QAM_W'(3)) ? qam_held[1:0] : 2'd0;

    always_comb begin
      for (int k = 0; k < PRIOR_AXIS_BITS; k++) begin
        prior_axis[0][k] = (k < int'(axis_bits)) ? prior_held[k] : '0;
        prior_axis[1][k] = (k < int'(axis_bits)) ? prior_held[int'(axis_bits)+k] : '0;
      end
    end

    // L_A f, split into two halves of f
    always_ff @(posedge clk) begin
      for (int a = 0; a < 2; a++) begin
        for (int k = 0; k < PRIOR_AXIS_BITS; k++) begin
          part_lo[a][k] <= prior_axis[a][k] * $signed({1'b0, layer_scale[i][SCALE_HALF-1:0]});
          part_hi[a][k] <= prior_axis[a][k] * $signed({1'b0, layer_scale[i][F_W-1:SCALE_HALF]});
        end
      end
      bits_q[1] <= axis_bits;
    end

    // rnd(L_A f, 24)
    always_ff @(posedge clk) begin
      for (int a = 0; a < 2; a++) begin
        for (int k = 0; k < PRIOR_AXIS_BITS; k++) begin
          rounded[a][k] <= ROUNDED_W'((FULL_PROD_W'(part_lo[a][k])
                                       + (FULL_PROD_W'(part_hi[a][k]) <<< SCALE_HALF)
                                       + (FULL_PROD_W'(1) <<< (A_SHIFT - 1))) >>> A_SHIFT);
        end
      end
      bits_q[2] <= bits_q[1];
    end

    // A
    always_ff @(posedge clk) begin
      for (int a = 0; a < 2; a++) begin
        for (int k = 0; k < PRIOR_AXIS_BITS; k++) a_value[a][k] <= saturate_a(rounded[a][k]);
      end
      bits_q[3] <= bits_q[2];
    end

    // PAIR SUMS
    // Only 64-QAM labels combine A1 and A2, in the entries of levels 3 and -3.
    always_ff @(posedge clk) begin
      for (int a = 0; a < 2; a++) begin
        a_01[a] <= a_sum_t'(a_value[a][0]) + a_sum_t'(a_value[a][1]);
        a_02[a] <= a_sum_t'(a_value[a][0]) + a_sum_t'(a_value[a][2]);
        a_12[a] <= (bits_q[3] == 2'd3) ? a_sum_t'(a_value[a][1]) + a_sum_t'(a_value[a][2]) : '0;
        for (int k = 0; k < PRIOR_AXIS_BITS; k++) a_single[a][k] <= a_value[a][k];
      end
    end

    // TABLE BY LEVEL
    // Gray labels of the levels 1, 3, 5, 7, -7, -5, -3, -1 are 110, 111, 101, 100, 000, 001,
    // 011, 010 at 64-QAM. With the bits past c zero and A1 + A2 kept to 64-QAM, the same
    // entries serve 16-QAM and QPSK.
    always_ff @(posedge clk) begin
      prior_axis_t axis_table[2];
      for (int a = 0; a < 2; a++) begin
        axis_table[a][0] = prior_entry_t'(a_01[a]);
        axis_table[a][1] = prior_entry_t'(a_single[a][0]) + prior_entry_t'(a_12[a]);
        axis_table[a][2] = prior_entry_t'(a_02[a]);
        axis_table[a][3] = prior_entry_t'(a_single[a][0]);
        axis_table[a][4] = '0;
        axis_table[a][5] = prior_entry_t'(a_single[a][2]);
        axis_table[a][6] = prior_entry_t'(a_12[a]);
        axis_table[a][7] = prior_entry_t'(a_single[a][1]);
      end
      prior_table.re <= axis_table[0];
      prior_table.im <= axis_table[1];
    end

    assign out_prior[i] = prior_table;

    // SLICER SETUP
    if (i == LAYERS - 1) begin : g_soft
      logic used_q1;

      always_ff @(posedge clk) begin
        used_q1       <= in_rot.layer_used[i];
        out_soft_used <= used_q1;
      end
    end else begin : g_hard
      localparam int unsigned SETUP_HELD = HELD - 1;

      coef_t               s_q   [1:SETUP_HELD];
      logic    [QAM_W-1:0] qam_q [1:SETUP_HELD];
      logic                used_q[1:SETUP_HELD];
      slicer_t             setup;

      always_ff @(posedge clk) begin
        s_q[1]    <= in_rot.s[i];
        qam_q[1]  <= in_rot.layer_qam[i];
        used_q[1] <= in_rot.layer_used[i];
        for (int stage = 2; stage <= SETUP_HELD; stage++) begin
          s_q[stage]    <= s_q[stage-1];
          qam_q[stage]  <= qam_q[stage-1];
          used_q[stage] <= used_q[stage-1];
        end
      end

      always_ff @(posedge clk) begin
        setup <= slicer_setup(s_q[SETUP_HELD], qam_q[SETUP_HELD], used_q[SETUP_HELD]);
      end

      assign out_slicer[i] = setup;
    end
  end

endmodule
