// V = U^-1 and the inverse V D^-1 V^H of the LDL^H core.
module gmd_ldl_solve
  import gmd_ldl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,       // stage VDV_IN
    // Row 2 has only u_23, and the diagonal and lower entries of each row are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_cplx_t     [    DIM-2:0][DIM-1:0] u,           // u_jk at u_at(j, k)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    DIM-1:0][ DW-1:0] delta_mant,  // delta_j at delta_at(j)
    input  exp_t        [    DIM-1:0]          delta_exp,
    output z_cplx_t     [ENTRIES-1:0]          z,           // at Z_DONE, for one cycle
    output logic signed [     EW-1:0]          zeta         // weight 2^zeta of z, at Z_DONE
);

  localparam v_comp_t V_MAX = ~(v_comp_t'(1) <<< (VW - 1));
  localparam v_comp_t V_MIN = v_comp_t'(1) <<< (VW - 1);

  // Every value below is held for SPACING cycles from the stage in its name, and each delay
  // carries a whole window to the stage where it is used.
  function automatic v_cplx_t negate(input v_cplx_t value);
    v_cplx_t result;
    for (int c = 0; c < 2; c++) result[c] = (value[c] == V_MIN) ? V_MAX : -value[c];
    return result;
  endfunction

  // FIRST SUPERDIAGONAL
  v_cplx_t v01;
  v_cplx_t v12;
  v_cplx_t v23;

  always_ff @(posedge clk) begin
    v01 <= negate(u[0][1]);
    v12 <= negate(u[1][2]);
    v23 <= negate(u[2][3]);
  end

  // V_02
  v_cplx_t u02_at_v02;
  v_cplx_t u12_at_v02;
  v_cplx_t v01_at_v02;
  v_cplx_t v02;

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V02_IN - u_at(0, 2))
  ) u_u02_delay (
      .clk     (clk),
      .in_data (u[0][2]),
      .out_data(u02_at_v02)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V02_IN - u_at(1, 2))
  ) u_u12_delay (
      .clk     (clk),
      .in_data (u[1][2]),
      .out_data(u12_at_v02)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V02_IN - V01_AT)
  ) u_v01_v02_delay (
      .clk     (clk),
      .in_data (v01),
      .out_data(v01_at_v02)
  );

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
      .b     (u12_at_v02),
      .result(v02)
  );

  // V_13 AND V_03
  v_cplx_t u03_at_v3;
  v_cplx_t u13_at_v3;
  v_cplx_t u23_at_v3;
  v_cplx_t v01_at_v3;
  v_cplx_t v12_at_v3;
  v_cplx_t v02_at_v3;
  v_cplx_t v13;
  v_cplx_t v03;

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - u_at(0, 3))
  ) u_u03_delay (
      .clk     (clk),
      .in_data (u[0][3]),
      .out_data(u03_at_v3)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - u_at(1, 3))
  ) u_u13_delay (
      .clk     (clk),
      .in_data (u[1][3]),
      .out_data(u13_at_v3)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - u_at(2, 3))
  ) u_u23_delay (
      .clk     (clk),
      .in_data (u[2][3]),
      .out_data(u23_at_v3)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - V02_IN)
  ) u_v01_v3_delay (
      .clk     (clk),
      .in_data (v01_at_v02),
      .out_data(v01_at_v3)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - V12_AT)
  ) u_v12_v3_delay (
      .clk     (clk),
      .in_data (v12),
      .out_data(v12_at_v3)
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(V3_IN - V02_AT)
  ) u_v02_v3_delay (
      .clk     (clk),
      .in_data (v02),
      .out_data(v02_at_v3)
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
      .base  (u13_at_v3),
      .a     (v12_at_v3),
      .b     (u23_at_v3),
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
      .base  (u03_at_v3),
      .a     ({v02_at_v3, v01_at_v3}),
      .b     ({u23_at_v3, u13_at_v3}),
      .result(v03)
  );

  // V AND THE PIVOT RECIPROCALS AT THE INVERSE
  v_cplx_t [DIM-1:0][DIM-1:0] v;

  for (genvar j = 0; j < DIM; j++) begin : g_zero_row
    for (genvar k = 0; k <= j; k++) begin : g_zero_col
      assign v[j][k] = '0;
    end
  end

  gmd_ldl_delay #(
      .W    (4 * VW),
      .DEPTH(VDV_IN - V3_IN - CDOT_LATENCY)
  ) u_v3_delay (
      .clk     (clk),
      .in_data ({v13, v03}),
      .out_data({v[1][3], v[0][3]})
  );

  // The delays continue from the cdot inputs, so each value is stored once.
  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(VDV_IN - V3_IN)
  ) u_v01_delay (
      .clk     (clk),
      .in_data (v01_at_v3),
      .out_data(v[0][1])
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(VDV_IN - V3_IN)
  ) u_v12_delay (
      .clk     (clk),
      .in_data (v12_at_v3),
      .out_data(v[1][2])
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(VDV_IN - V23_AT)
  ) u_v23_delay (
      .clk     (clk),
      .in_data (v23),
      .out_data(v[2][3])
  );

  gmd_ldl_delay #(
      .W    (2 * VW),
      .DEPTH(VDV_IN - V3_IN)
  ) u_v02_delay (
      .clk     (clk),
      .in_data (v02_at_v3),
      .out_data(v[0][2])
  );

  logic [DIM-1:0][DW-1:0] delta_mant_a;
  exp_t [DIM-1:0]         delta_exp_a;

  for (genvar m = 0; m < DIM; m++) begin : g_delta
    gmd_ldl_delay #(
        .W    (DW + EW),
        .DEPTH(VDV_IN - delta_at(m))
    ) u_delta_delay (
        .clk     (clk),
        .in_data ({delta_mant[m], delta_exp[m]}),
        .out_data({delta_mant_a[m], delta_exp_a[m]})
    );
  end

  // V D^-1 V^H
  gmd_ldl_vdv u_vdv (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .v         (v),
      .delta_mant(delta_mant_a),
      .delta_exp (delta_exp_a),
      .z         (z),
      .zeta      (zeta)
  );

endmodule
