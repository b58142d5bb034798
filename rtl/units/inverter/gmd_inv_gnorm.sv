// Row normalization of four rows of G to 12-bit mantissas with one exponent per row, and their filtered noise.
module gmd_inv_gnorm
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned GROUPS = 2  // antenna blocks
) (
    input logic clk,
    input logic rst_n,
    input logic in_en,
    input cmat_t [GROUPS-1:0] in_block,
    input mexp_t [GROUPS-1:0] in_x,
    input logic [EXP_W-1:0] in_e,
    input logic [DIM*GROUPS-1:0][NOISE_W-1:0] in_vars,  // antenna variances, U0.32
    output logic out_en,  // GNORM_LATENCY after in_en
    output logic [DIM-1:0][DIM*GROUPS-1:0][G_CPLX_W-1:0] out_g,
    output logic [DIM-1:0][G_EXP_W-1:0] out_exp,
    output gnoise_t [DIM-1:0] out_noise  // unscaled, not clamped
);

  localparam int unsigned ROW_COMPS = 2 * DIM * GROUPS;
  localparam int unsigned SHIFT_W = $clog2(ALIGN_MAX + 1);
  localparam int unsigned T_ROWS = 3;  // normalized rows in place
  localparam int unsigned T_SLOT = 6;
  localparam int unsigned T_OUT = GNORM_LATENCY - 1;

  // Calls of one period come 4 cycles apart, so each register must be read within 4 cycles.
  if (T_SLOT < T_ROWS || T_SLOT > T_ROWS + 3 || T_OUT <= T_SLOT || T_OUT > T_SLOT + 4) begin : g_hold_check
    $error("the held rows do not meet GNORM_LATENCY");
  end

  // ALIGNMENT
  mexp_t x_max;

  always_comb begin
    x_max = in_x[0];
    for (int unsigned g = 1; g < GROUPS; g++) begin
      if (in_x[g] > x_max) x_max = in_x[g];
    end
  end

  logic    [       DIM-1:0][ROW_COMPS-1:0][INV_MANT_W-1:0] aligned_q;
  weight_t                                                 weight_q;
  mexp_t                                                   x_q;
  logic    [     EXP_W-1:0]                                e_q;
  logic    [DIM*GROUPS-1:0][  NOISE_W-1:0]                 vars_q;
  logic    [       T_OUT:0]                                stage_en;
  logic                                                    en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_en[T_OUT:1] <= '0;
    else stage_en[T_OUT:1] <= stage_en[T_OUT-1:0];
  end

  assign stage_en[0] = in_en;
  assign en_q = stage_en[1];

  logic [GROUPS-1:0][SHIFT_W-1:0] shift;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [INV_EXP_W:0] gap;
      gap = (INV_EXP_W + 1)'(x_max) - (INV_EXP_W + 1)'(in_x[g]);
      shift[g] = (int'(gap) > ALIGN_MAX) ? SHIFT_W'(ALIGN_MAX) : SHIFT_W'(gap);
    end
  end

  always_ff @(posedge clk) begin
    if (in_en) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned r = 0; r < DIM; r++) begin
          for (int unsigned c = 0; c < DIM; c++) begin
            aligned_q[r][2*(DIM*g+c)]   <= in_block[g][mat_index(r, c)].re >>> shift[g];
            aligned_q[r][2*(DIM*g+c)+1] <= in_block[g][mat_index(r, c)].im >>> shift[g];
          end
        end
      end
      weight_q <= weight_t'(x_max) - weight_t'(INV_FRAC) + weight_t'(in_e);
      x_q      <= x_max;
      e_q      <= in_e;
      vars_q   <= in_vars;
    end
  end

  // ROW NORMALIZATION
  logic [DIM-1:0]                               row_en;
  logic [DIM-1:0][DIM*GROUPS-1:0][G_CPLX_W-1:0] row_g;
  logic [DIM-1:0][   G_EXP_W-1:0]               row_exp;

  for (genvar r = 0; r < DIM; r++) begin : g_row
    gmd_cmat_norm #(
        .N     (ROW_COMPS),
        .IN_W  (INV_MANT_W),
        .OUT_W (G_MANT_W),
        .TARGET(G_FRAC),
        .X_W   (G_EXP_W),
        .X_MIN (-(2 ** (G_EXP_W - 1))),
        .X_MAX (2 ** (G_EXP_W - 1) - 1),
        .X_ZERO(0)
    ) u_norm (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_en    (en_q),
        .in_comp  (aligned_q[r]),
        .in_weight(weight_q),
        .out_en   (row_en[r]),
        .out_mant (row_g[r]),
        .out_x    (row_exp[r])
    );
  end

  // The enables come from stage_en, which runs in step with the rows.
  logic unused_row_en;
  assign unused_row_en = ^row_en;

  // FILTERED NOISE
  gmd_inv_gnoise #(
      .GROUPS(GROUPS)
  ) u_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_en    (en_q),
      .in_rows  (aligned_q),
      .in_x     (x_q),
      .in_e     (e_q),
      .in_vars  (vars_q),
      .out_noise(out_noise)
  );

  // ROWS HELD FOR THE NOISE
  logic [DIM-1:0][DIM*GROUPS-1:0][G_CPLX_W-1:0] slot_g;
  logic [DIM-1:0][   G_EXP_W-1:0]               slot_exp;

  always_ff @(posedge clk) begin
    if (stage_en[T_SLOT]) begin
      slot_g   <= row_g;
      slot_exp <= row_exp;
    end
    if (stage_en[T_OUT]) begin
      out_g   <= slot_g;
      out_exp <= slot_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_en <= 1'b0;
    else out_en <= stage_en[T_OUT];
  end

endmodule
