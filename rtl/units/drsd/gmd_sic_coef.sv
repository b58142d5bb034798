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
    output z_cplx_t      [   LAYERS-1:0] out_z,          // cycle SOFT_CYCLE
    output logic                         out_soft_used,  // cycle SOFT_CYCLE
    output mult_table_t  [   LAYERS-1:0] out_g,          // layer i in layer_cycle(i)
    output mu_table_t    [   LAYERS-1:0] out_mu,         // layer i in layer_cycle(i) + 3
    output cmult_table_t [OFF_PAIRS-1:0] out_rho,        // pair (k, i) in layer_cycle(i)
    output slicer_t      [   LAYERS-2:0] out_slicer      // layer i in layer_cycle(i) - 1
);

  // mu joins a layer 3 cycles after its other tables, when the lane forms its term.
  localparam int unsigned MU_LAG = 3;

  z_cplx_t [LAYERS-1:0] z_q1;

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
