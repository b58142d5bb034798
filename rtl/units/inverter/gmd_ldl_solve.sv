// V = U^-1 and the inverse V D^-1 V^H of the LDL^H core.
module gmd_ldl_solve
  import gmd_ldl_pkg::*;
(
    input logic clk,
    input v_cplx_t [DIM-2:0][DIM-1:0] u,  // row j at STEP_CYCLES j + ROW_U_OFFSET
    input logic [DIM-1:0][DW-1:0] delta_mant,  // pivot j at STEP_CYCLES j + ROW_D_OFFSET
    input exp_t [DIM-1:0] delta_exp,
    output z_cplx_t [ENTRIES-1:0] z,  // at Z_DONE
    output logic signed [EW-1:0] zeta  // weight 2^zeta of z, at Z_DONE
);

  localparam int unsigned T_U0 = ROW_U_OFFSET;
  localparam int unsigned T_U1 = T_U0 + STEP_CYCLES;
  localparam int unsigned T_U2 = T_U1 + STEP_CYCLES;
  localparam int unsigned T_V02 = T_U1 + V_LATENCY;
  localparam int unsigned T_V = T_U2 + V_LATENCY;
  localparam int unsigned T_A = A_START + 4;
  localparam int unsigned Z_DONE = T_A + Z_LATENCY;

  localparam v_comp_t V_ONE = v_comp_t'(1) <<< VF;
  localparam v_comp_t V_MAX = ~(v_comp_t'(1) <<< (VW - 1));
  localparam v_comp_t V_MIN = v_comp_t'(1) <<< (VW - 1);

  // DELAYED OPERANDS
  function automatic v_cplx_t negate(input v_cplx_t value);
    v_cplx_t result;
    for (int c = 0; c < 2; c++) result[c] = (value[c] == V_MIN) ? V_MAX : -value[c];
    return result;
  endfunction

  v_cplx_t v01;
  v_cplx_t v12;
  v_cplx_t v23;

  always_ff @(posedge clk) begin
    v01 <= negate(u[0][1]);
    v12 <= negate(u[1][2]);
    v23 <= negate(u[2][3]);
  end

  v_cplx_t u02_at_v02;
  v_cplx_t v01_at_v02;
  v_cplx_t u13_at_v;
  v_cplx_t v12_at_v;
  v_cplx_t u03_at_v;
  v_cplx_t v01_at_v;
  v_cplx_t v02;
  v_cplx_t v02_at_v;

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U1 - T_U0)
  ) u_u02_delay (
      .clk     (clk),
      .in_data (u[0][2]),
      .out_data(u02_at_v02)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U1 - T_U0 - 1)
  ) u_v01_early_delay (
      .clk     (clk),
      .in_data (v01),
      .out_data(v01_at_v02)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U2 - T_U1)
  ) u_u13_delay (
      .clk     (clk),
      .in_data (u[1][3]),
      .out_data(u13_at_v)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U2 - T_U1 - 1)
  ) u_v12_delay (
      .clk     (clk),
      .in_data (v12),
      .out_data(v12_at_v)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U2 - T_U0)
  ) u_u03_delay (
      .clk     (clk),
      .in_data (u[0][3]),
      .out_data(u03_at_v)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U2 - T_U0 - 1)
  ) u_v01_delay (
      .clk     (clk),
      .in_data (v01),
      .out_data(v01_at_v)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_U2 - T_V02)
  ) u_v02_delay (
      .clk     (clk),
      .in_data (v02),
      .out_data(v02_at_v)
  );

  // STRICT UPPER TRIANGLE OF V
  v_cplx_t v13;
  v_cplx_t v03;

  gmd_ldl_cdot #(
      .TERMS (1),
      .A_W   (VW),
      .B_W   (VW),
      .OUT_W (VW),
      .FRAC  (VF),
      .NEGATE(1'b1)
  ) u_v02 (
      .clk   (clk),
      .base  (u02_at_v02),
      .a     (v01_at_v02),
      .b     (u[1][2]),
      .result(v02)
  );

  gmd_ldl_cdot #(
      .TERMS (1),
      .A_W   (VW),
      .B_W   (VW),
      .OUT_W (VW),
      .FRAC  (VF),
      .NEGATE(1'b1)
  ) u_v13 (
      .clk   (clk),
      .base  (u13_at_v),
      .a     (v12_at_v),
      .b     (u[2][3]),
      .result(v13)
  );

  gmd_ldl_cdot #(
      .TERMS (2),
      .A_W   (VW),
      .B_W   (VW),
      .OUT_W (VW),
      .FRAC  (VF),
      .NEGATE(1'b1)
  ) u_v03 (
      .clk   (clk),
      .base  (u03_at_v),
      .a     ({v02_at_v, v01_at_v}),
      .b     ({u[2][3], u13_at_v}),
      .result(v03)
  );

  // V AT THE INVERSE
  v_cplx_t [DIM-1:0][DIM-1:0] v;

  always_comb begin
    v = '0;
    for (int j = 0; j < DIM; j++) v[j][j][0] = V_ONE;
    v[1][3] = v13;
    v[0][3] = v03;
  end

  v_cplx_t v_01_final;
  v_cplx_t v_12_final;
  v_cplx_t v_23_final;
  v_cplx_t v_02_final;

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_V - T_U0 - 1)
  ) u_v01_final (
      .clk     (clk),
      .in_data (v01),
      .out_data(v_01_final)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_V - T_U1 - 1)
  ) u_v12_final (
      .clk     (clk),
      .in_data (v12),
      .out_data(v_12_final)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_V - T_U2 - 1)
  ) u_v23_final (
      .clk     (clk),
      .in_data (v23),
      .out_data(v_23_final)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(T_V - T_V02)
  ) u_v02_final (
      .clk     (clk),
      .in_data (v02),
      .out_data(v_02_final)
  );

  v_cplx_t [DIM-1:0][DIM-1:0] v_full;

  always_comb begin
    v_full = v;
    v_full[0][1] = v_01_final;
    v_full[1][2] = v_12_final;
    v_full[2][3] = v_23_final;
    v_full[0][2] = v_02_final;
  end

  // PIVOT RECIPROCALS AT THE INVERSE
  logic [DIM-1:0][DW-1:0] delta_mant_a;
  exp_t [DIM-1:0]         delta_exp_a;

  for (genvar m = 0; m < DIM; m++) begin : g_delta
    gmd_ldl_delay #(
        .W    (DW + EW),
        .DEPTH(A_START - ROW_D_OFFSET - STEP_CYCLES * m)
    ) u_delta_delay (
        .clk     (clk),
        .in_data ({delta_mant[m], delta_exp[m]}),
        .out_data({delta_mant_a[m], delta_exp_a[m]})
    );
  end

  // BLOCK EXPONENT OF THE INVERSE
  exp_t        [DIM-1:0]              delta_exp_q;
  logic signed [ EW-1:0]              exp_max;
  logic        [DIM-1:0][SHIFT_W-1:0] shift;
  logic signed [ EW-1:0]              zeta_a;

  always_ff @(posedge clk) begin
    logic signed [EW-1:0] largest;
    largest = delta_exp_a[0];
    for (int m = 1; m < DIM; m++) begin
      if (delta_exp_a[m] > largest) largest = delta_exp_a[m];
    end
    exp_max     <= largest;
    delta_exp_q <= delta_exp_a;
  end

  // The shift saturates at the largest code, which rounds every product to zero as well.
  always_ff @(posedge clk) begin
    for (int m = 0; m < DIM; m++) begin
      logic signed [EW:0] amount;
      amount = (EW + 1)'(exp_max) - (EW + 1)'(delta_exp_q[m]) + (EW + 1)'(VF + DW - ZT);
      shift[m] <= (amount > (EW + 1)'({SHIFT_W{1'b1}})) ? {SHIFT_W{1'b1}} : SHIFT_W'(amount);
    end
    zeta_a <= exp_max + EW'(DW) - EW'(ZT);
  end

  gmd_ldl_delay #(
      .W    (EW),
      .DEPTH(Z_DONE - A_START - 2)
  ) u_zeta_delay (
      .clk     (clk),
      .in_data (zeta_a),
      .out_data(zeta)
  );

  // V D^-1
  z_cplx_t [DIM-1:0][DIM-1:0] a_scaled;

  for (genvar j = 0; j < DIM; j++) begin : g_a_row
    for (genvar m = 0; m < DIM; m++) begin : g_a_col
      if (m >= j) begin : g_upper
        gmd_ldl_scale #(
            .A_W  (VW),
            .M_W  (DW),
            .OUT_W(ZW)
        ) u_scale (
            .clk   (clk),
            .a     (v_full[j][m]),
            .mant  (delta_mant_a[m]),
            .shift (shift[m]),
            .result(a_scaled[j][m])
        );
      end else begin : g_lower
        assign a_scaled[j][m] = '0;
      end
    end
  end

  // V AT THE PRODUCTS
  v_cplx_t [DIM-2:0][DIM-1:0] v_z;

  gmd_ldl_delay #(
      .W    (2 * VW * DIM * (DIM - 1)),
      .DEPTH(T_A - T_V)
  ) u_v_z_delay (
      .clk     (clk),
      .in_data (v_full[DIM-2:0]),
      .out_data(v_z)
  );

  // (V D^-1) V^H
  for (genvar j = 0; j < DIM; j++) begin : g_z_row
    for (genvar k = j; k < DIM; k++) begin : g_z_col
      localparam int E = entry(j, k);

      if (k < DIM - 1) begin : g_sum
        localparam int unsigned TERMS = DIM - 1 - k;

        z_cplx_t [TERMS-1:0] a_terms;
        v_cplx_t [TERMS-1:0] v_terms;

        for (genvar t = 0; t < TERMS; t++) begin : g_terms
          assign a_terms[t] = a_scaled[j][k+1+t];
          assign v_terms[t] = v_z[k][k+1+t];
        end

        gmd_ldl_cdot #(
            .TERMS    (TERMS),
            .A_W      (ZW),
            .B_W      (VW),
            .OUT_W    (ZW),
            .FRAC     (VF),
            .CONJ_B   (1'b1),
            .REAL_ONLY(j == k)
        ) u_z (
            .clk   (clk),
            .base  (a_scaled[j][k]),
            .a     (a_terms),
            .b     (v_terms),
            .result(z[E])
        );
      end else begin : g_last
        z_cplx_t z_last;

        gmd_ldl_delay #(
            .W    (2 * ZW),
            .DEPTH(Z_LATENCY)
        ) u_z_delay (
            .clk     (clk),
            .in_data (a_scaled[j][k]),
            .out_data(z_last)
        );

        assign z[E][0] = z_last[0];
        assign z[E][1] = (j == k) ? '0 : z_last[1];
      end
    end
  end

endmodule
