// 4x4 Hermitian inverse through an LDL^H factorization, one request every SPACING cycles.
module gmd_ldl_core
  import gmd_ldl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          gmd_ldl_if.core ldl
);

  localparam int unsigned TAG_W = ldl.TAG_W;
  localparam int unsigned LAST_STEP = DIM - 1;
  localparam int unsigned T_FLAGS = step_at(LAST_STEP) + 1;
  localparam int unsigned T_OUT = CORE_LATENCY - 1;

  // REQUEST REGISTER
  s_cplx_t     [    ENTRIES-1:0] s0;
  logic signed [         XW-1:0] x0;
  logic        [      LAM_W-1:0] lambda0;
  logic        [        DIM-1:0] pad0;
  logic        [      TAG_W-1:0] tag0;

  // Requests are SPACING cycles apart, so the request register holds each one that long.
  always_ff @(posedge clk) begin
    if (ldl.req_valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        s0[e][0] <= S_W'($signed(ldl.req_a[e][MW-1:0]));
        s0[e][1] <= (row_of(e) == col_of(e)) ? '0 : S_W'($signed(ldl.req_a[e][2*MW-1:MW]));
      end
      x0         <= ldl.req_exp;
      lambda0    <= LAM_W'(ldl.req_lambda_mant);
      pad0       <= ldl.req_pad;
      tag0       <= ldl.req_tag;
    end
  end

  // STAGE VALIDS
  logic [T_OUT:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[T_OUT-1:0], ldl.req_valid};
  end

  // FACTORIZATION
  s_cplx_t [DIM-1:0][ENTRIES-1:0] s_step;
  logic    [DIM-1:0][  LAM_W-1:0] lambda_step;
  logic    [DIM-1:0][     GW-1:0] gamma_mant_step;
  exp_t    [DIM-1:0]              gamma_exp_step;
  logic    [DIM-1:0][    P_W-1:0] pivot;
  logic    [DIM-1:0]              ill_step;
  logic    [DIM-1:0]              ill_at_flags;
  logic    [DIM-1:0][     DW-1:0] delta_mant;
  exp_t    [DIM-1:0]              delta_exp;
  // Row 3 of U is empty, so the last row output stays unconnected.
  /* verilator lint_off UNUSEDSIGNAL */
  v_cplx_t [DIM-1:0][    DIM-1:0] u;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_step[0]          = s0;
  assign lambda_step[0]     = lambda0;
  assign gamma_mant_step[0] = GW'(1) << (GW - 1);
  assign gamma_exp_step[0]  = -EW'(GW - 1);

  for (genvar j = 0; j < DIM; j++) begin : g_step
    logic    [    1:0] pad_and_unused;
    logic              pad_j;
    s_cplx_t [DIM-1:0] w;

    gmd_ldl_delay #(
        .W    (1),
        .DEPTH(step_at(j))
    ) u_ctrl_delay (
        .clk     (clk),
        .in_data (pad0[j]),
        .out_data(pad_j)
    );

    gmd_ldl_pivot u_pivot (
        .clk      (clk),
        .pivot_raw(s_step[j][entry(j, j)][0]),
        .lambda   (lambda_step[j]),
        .pad      (pad_j),
        .pivot    (pivot[j]),
        .ill      (ill_step[j])
    );

    gmd_ldl_delay #(
        .W    (1),
        .DEPTH(T_FLAGS - step_at(j) - 1)
    ) u_ill_delay (
        .clk     (clk),
        .in_data (ill_step[j]),
        .out_data(ill_at_flags[j])
    );

    for (genvar k = 0; k < DIM; k++) begin : g_w
      if (k > j) begin : g_upper
        assign w[k] = s_step[j][entry(j, k)];
      end else begin : g_lower
        assign w[k] = '0;
      end
    end

    gmd_ldl_row #(
        .J(j)
    ) u_row (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (stage_valid[step_at(j)]),
        .pivot     (pivot[j]),
        .gamma_mant(gamma_mant_step[j]),
        .gamma_exp (gamma_exp_step[j]),
        .w         (w),
        .delta_mant(delta_mant[j]),
        .delta_exp (delta_exp[j]),
        .u         (u[j])
    );

    if (j < LAST_STEP) begin : g_elim
      gmd_ldl_elim #(
          .J(j)
      ) u_elim (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (stage_valid[step_at(j)+1]),
          .s_in          (s_step[j]),
          .lambda_in     (lambda_step[j]),
          .gamma_mant_in (gamma_mant_step[j]),
          .gamma_exp_in  (gamma_exp_step[j]),
          .pivot         (pivot[j]),
          .s_out         (s_step[j+1]),
          .lambda_out    (lambda_step[j+1]),
          .gamma_mant_out(gamma_mant_step[j+1]),
          .gamma_exp_out (gamma_exp_step[j+1])
      );
    end
  end

  // INVERSE
  z_cplx_t     [ENTRIES-1:0] z;
  logic signed [     EW-1:0] zeta;

  gmd_ldl_solve u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (stage_valid[VDV_IN]),
      .u         (u[DIM-2:0]),
      .delta_mant(delta_mant),
      .delta_exp (delta_exp),
      .z         (z),
      .zeta      (zeta)
  );

  // RESPONSE NORMALIZATION
  logic signed [XW-1:0] x_z;
  logic                 ill_out;

  gmd_ldl_delay #(
      .W    (XW),
      .DEPTH(Z_DONE)
  ) u_exp_delay (
      .clk     (clk),
      .in_data (x0),
      .out_data(x_z)
  );

  gmd_ldl_delay #(
      .W    (1),
      .DEPTH(T_OUT - T_FLAGS - 1)
  ) u_ill_out_delay (
      .clk     (clk),
      .in_data (|ill_at_flags),
      .out_data(ill_out)
  );

  logic [ZW-1:0] magnitude_or;

  always_comb begin
    magnitude_or = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int c = 0; c < 2; c++) begin
        magnitude_or |= z[e][c][ZW-1] ? ~z[e][c] : z[e][c];
      end
    end
  end

  z_cplx_t     [ENTRIES-1:0] z_q;
  logic        [SHIFT_W-1:0] z_len;
  logic signed [     EW-1:0] weight;

  always_ff @(posedge clk) begin
    z_q    <= z;
    z_len  <= bitlen(128'(magnitude_or));
    weight <= zeta + EW'(OUT_NORM) - EW'(x_z);
  end

  logic signed [EW-1:0] rsp_exp_wide;
  logic signed [EW-1:0] out_shift;

  assign out_shift    = EW'(z_len) - EW'(OUT_NORM);
  assign rsp_exp_wide = weight + EW'(z_len);

  localparam z_comp_t Z_ONE = 1;

  // The diagonal entry of the largest pivot reciprocal is at least 2^(ZT-1), so z is never all zero.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int c = 0; c < 2; c++) begin
        if (out_shift > 0)
          ldl.rsp_inv[e][c*MW+:MW] <= MW'(((z_q[e][c] >>> (out_shift - 1)) + Z_ONE) >>> 1);
        else ldl.rsp_inv[e][c*MW+:MW] <= MW'(z_q[e][c] <<< (-out_shift));
      end
    end
    if (rsp_exp_wide > EW'((1 << (XW - 1)) - 1)) ldl.rsp_exp <= XW'((1 << (XW - 1)) - 1);
    else if (rsp_exp_wide < -EW'(1 << (XW - 1))) ldl.rsp_exp <= -XW'(1 << (XW - 1));
    else ldl.rsp_exp <= XW'(rsp_exp_wide);
    ldl.rsp_ill <= ill_out;
  end

  // VALID AND TAG
  assign ldl.rsp_valid = stage_valid[T_OUT];

  gmd_ldl_delay #(
      .W    (TAG_W),
      .DEPTH(T_OUT)
  ) u_tag_delay (
      .clk     (clk),
      .in_data (tag0),
      .out_data(ldl.rsp_tag)
  );

endmodule
