// Residual variance and per-vector SINR of each lane of the linear detector.
module gmd_lindet_sinr
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned PROD_W = 2 * CPL_W + VAR_W,
    parameter int unsigned NOISE_LEAD = 16,  // in_noise is at cycle -NOISE_LEAD
    parameter int unsigned LATENCY = 23  // in_var_prod to out_sinr
) (
    input  logic                        clk,
    input  logic    [       PROD_W-1:0] in_var_prod [NUM_STREAMS/2][MAX_STREAMS],  // cycle 0
    input  ufloat_t [NUM_STREAMS/2-1:0] in_noise,
    input  logic    [     CPL_SH_W-1:0] in_sh,                                     // cycle 3
    input  logic    [       FEXP_W-1:0] in_bias_exp [NUM_STREAMS/2],               // cycle 4
    input  ufloat_t [NUM_STREAMS/2-1:0] in_bias,                                   // cycle 6
    input  ufloat_t [NUM_STREAMS/2-1:0] in_bias_late,                              // cycle 8
    input  logic    [NUM_STREAMS/2-1:0] in_row_zero,                               // cycle 8
    output ufloat_t [NUM_STREAMS/2-1:0] out_sinr
);

  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned TERMS = MAX_STREAMS;

  // STAGES
  // Stage n is the register that holds a half n cycles after its products were on in_var_prod,
  // which is cycle 0 of the port comments.
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned ST_T = 3;
  localparam int unsigned ST_T_LEN = ST_T + 1;  // p_T
  localparam int unsigned ST_TERMS = ST_T_LEN + 1;  // t_T and E_T
  localparam int unsigned ST_ALIGN = ST_TERMS + 1;
  localparam int unsigned ST_V = ST_ALIGN + 1;  // V_m and E_V
  localparam int unsigned ST_RECIP_IN = ST_V + 2;
  localparam int unsigned ST_RECIP_OUT = ST_RECIP_IN + RECIP_LATENCY;

  if (ST_RECIP_OUT + 1 != LATENCY) begin : g_latency_check
    $error("gmd_lindet_sinr: stage counts do not match LATENCY");
  end

  // DATAPATH WIDTHS
  localparam int unsigned T_SUM_W = PROD_W + 3;
  localparam int unsigned TERM_W = 18;  // mantissa of either term, top bit set when present
  localparam int unsigned U_W = TERM_W + 1;
  localparam int unsigned V_MANT_W = 16;
  localparam int unsigned BITLEN_W = 6;
  localparam int unsigned W_W = 2 * FMANT_W + V_MANT_W;
  localparam int unsigned RECIP_IN_W = 30;
  localparam int unsigned RECIP_OUT_W = 20;
  localparam int unsigned SINR_EXP_W = 10;
  localparam int unsigned ALIGN_W = 5;

  localparam int signed GAP_MAX = TERM_W;
  localparam int signed T_EXP_OFFSET = -33;
  localparam int signed SINR_EXP_OFFSET = 47;

  localparam ufloat_t UFLOAT_MAX = '{exp: {1'b0, {(FEXP_W - 1) {1'b1}}}, mant: {FMANT_W{1'b1}}};

  function automatic logic [BITLEN_W-1:0] bitlen(input logic [63:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) length = BITLEN_W'(i + 1);
    end
    return length;
  endfunction

  // A shift of TERM_W or more empties a term.
  function automatic logic [TERM_W-1:0] align(input logic [TERM_W-1:0] mant,
                                              input logic signed [SINR_EXP_W-1:0] gap);
    logic [TERM_W-1:0] aligned;
    if (gap >= SINR_EXP_W'(GAP_MAX)) aligned = '0;
    else aligned = mant >> ALIGN_W'(gap);
    return aligned;
  endfunction

  // VARIANCE SUM
  logic [T_SUM_W-1:0] cv_quad[LANES] [TERMS/2];
  logic [T_SUM_W-1:0] cv_pair[LANES] [TERMS/4];
  logic [T_SUM_W-1:0] t_sum  [LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < TERMS / 2; q++) begin
        cv_quad[l][q] <= T_SUM_W'(in_var_prod[l][2*q]) + T_SUM_W'(in_var_prod[l][2*q+1]);
      end
      for (int q = 0; q < TERMS / 4; q++) begin
        cv_pair[l][q] <= cv_quad[l][2*q] + cv_quad[l][2*q+1];
      end
      t_sum[l] <= cv_pair[l][0] + cv_pair[l][1];
    end
  end

  // STATE FIELDS
  ufloat_t [LANES-1:0] noise_t;
  ufloat_t [LANES-1:0] bias_x;
  logic    [LANES-1:0] row_zero_x;

  gmd_ldl_delay #(
      .W    (LANES * UFLOAT_W),
      .DEPTH(NOISE_LEAD + ST_TERMS)
  ) u_noise_delay (
      .clk     (clk),
      .in_data (in_noise),
      .out_data(noise_t)
  );

  always_ff @(posedge clk) begin
    bias_x     <= in_bias_late;
    row_zero_x <= in_row_zero;
  end

  // INTERFERENCE TERM
  logic        [   T_SUM_W-1:0] t_hold    [LANES];
  logic        [  BITLEN_W-1:0] t_len     [LANES];
  logic        [  CPL_SH_W-1:0] sh_hold;
  logic        [    TERM_W-1:0] t_mant    [LANES];
  logic signed [SINR_EXP_W-1:0] t_exp     [LANES];
  logic        [     LANES-1:0] t_present;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      t_hold[l] <= t_sum[l];
      t_len[l]  <= bitlen(64'(t_sum[l]));
    end
    sh_hold <= in_sh;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_t
    // The normalized mantissa sits in the low bits of the shifted sum.
    // verilator lint_off UNUSEDSIGNAL
    logic [T_SUM_W+TERM_W-1:0] t_shifted;
    // verilator lint_on UNUSEDSIGNAL

    logic signed [SINR_EXP_W-1:0] bias_exp_twice;

    assign t_shifted = {t_hold[l], TERM_W'(0)} >> t_len[l];
    assign bias_exp_twice = SINR_EXP_W'($signed(in_bias_exp[l])) <<< 1;

    always_ff @(posedge clk) begin
      t_mant[l] <= TERM_W'(t_shifted);
      t_exp[l] <= SINR_EXP_W'(t_len[l]) + bias_exp_twice - SINR_EXP_W'({sh_hold, 1'b0})
          + SINR_EXP_W'(T_EXP_OFFSET);
      t_present[l] <= (t_len[l] != '0);
    end
  end

  // ALIGNMENT
  // Each lane keeps the larger exponent of the terms present. A lane with neither term has
  // V'' = 0 and takes the largest SINR unless it has no gain.
  logic        [    TERM_W-1:0] t_aligned[LANES];
  logic        [    TERM_W-1:0] n_aligned[LANES];
  logic signed [SINR_EXP_W-1:0] sum_exp  [LANES];
  logic        [     LANES-1:0] v_zero;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_align
    logic [TERM_W-1:0] n_mant;
    logic signed [SINR_EXP_W-1:0] n_exp;
    logic n_present;
    logic signed [SINR_EXP_W-1:0] gap;  // E_T - E_N

    assign n_mant = {noise_t[l].mant, 2'b00};
    assign n_exp = SINR_EXP_W'($signed(noise_t[l].exp));
    assign n_present = (noise_t[l].mant != '0);
    assign gap = t_exp[l] - n_exp;

    always_ff @(posedge clk) begin
      if (t_present[l] && (!n_present || gap >= 0)) begin
        t_aligned[l] <= t_mant[l];
        n_aligned[l] <= align(n_mant, gap);
        sum_exp[l]   <= t_exp[l];
      end else begin
        t_aligned[l] <= align(t_mant[l], -gap);
        n_aligned[l] <= n_mant;
        sum_exp[l]   <= n_exp;
      end
      v_zero[l] <= !t_present[l] && !n_present;
    end
  end

  // NORMALIZED SUM
  logic        [  V_MANT_W-1:0] v_mant[LANES];
  logic signed [SINR_EXP_W-1:0] v_exp [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_v
    logic [U_W-1:0] u;

    assign u = U_W'(t_aligned[l]) + U_W'(n_aligned[l]);

    always_ff @(posedge clk) begin
      if (u[U_W-1]) begin
        v_mant[l] <= u[U_W-1-:V_MANT_W];
        v_exp[l]  <= sum_exp[l] + SINR_EXP_W'(1);
      end else begin
        v_mant[l] <= u[U_W-2-:V_MANT_W];
        v_exp[l]  <= sum_exp[l];
      end
    end
  end

  // BETA SQUARED TIMES V
  logic [ 2*FMANT_W-1:0] bias_sq [LANES];
  logic [       W_W-1:0] w_value [LANES];
  logic [RECIP_IN_W-1:0] recip_in[LANES];
  logic [  BITLEN_W-1:0] w_len   [LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) bias_sq[l] <= in_bias[l].mant * in_bias[l].mant;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_w
    // The normalized value sits in the low bits of the shifted one.
    // verilator lint_off UNUSEDSIGNAL
    logic [     W_W-1:0] w_shifted;
    // verilator lint_on UNUSEDSIGNAL
    logic [BITLEN_W-1:0] w_bits;

    always_ff @(posedge clk) begin
      w_value[l] <= bias_sq[l] * v_mant[l];
    end

    assign w_bits = bitlen(64'(w_value[l]));

    always_comb begin
      if (w_bits <= BITLEN_W'(RECIP_IN_W))
        w_shifted = w_value[l] << (BITLEN_W'(RECIP_IN_W) - w_bits);
      else w_shifted = w_value[l] >> (w_bits - BITLEN_W'(RECIP_IN_W));
    end

    always_ff @(posedge clk) begin
      recip_in[l] <= RECIP_IN_W'(w_shifted);
      w_len[l]    <= w_bits;
    end
  end

  // SINR EXPONENT AND SPECIAL CASES
  // Flags of stage ST_RECIP_IN + 1, delayed alongside the reciprocal
  typedef struct packed {
    logic                         zero;     // zero G row or bias mantissa, SINR zero
    logic                         largest;  // V'' = 0
    logic signed [SINR_EXP_W-1:0] exp;
  } sinr_side_t;

  sinr_side_t  [     LANES-1:0] sinr_side;
  sinr_side_t  [     LANES-1:0] sinr_side_out;
  logic        [     LANES-1:0] v_zero_x;
  logic signed [SINR_EXP_W-1:0] v_exp_x       [LANES];

  gmd_ldl_delay #(
      .W    (LANES),
      .DEPTH(ST_RECIP_IN - ST_ALIGN)
  ) u_v_zero_delay (
      .clk     (clk),
      .in_data (v_zero),
      .out_data(v_zero_x)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane_v_exp
    gmd_ldl_delay #(
        .W    (SINR_EXP_W),
        .DEPTH(ST_RECIP_IN - ST_V)
    ) u_v_exp_delay (
        .clk     (clk),
        .in_data (v_exp[l]),
        .out_data(v_exp_x[l])
    );
  end

  // A lane without gain is zero even beside V'' = 0, because lambda [P^-1]_kk can round to a
  // little below 1 in the inverter and leave a large bias.
  for (genvar l = 0; l < LANES; l++) begin : g_lane_sinr_side
    always_ff @(posedge clk) begin
      sinr_side[l].zero <= row_zero_x[l] || (bias_x[l].mant == '0);
      sinr_side[l].largest <= v_zero_x[l];
      sinr_side[l].exp <= SINR_EXP_W'(SINR_EXP_OFFSET) - SINR_EXP_W'(w_len[l]) - v_exp_x[l];
    end
  end

  gmd_ldl_delay #(
      .W    (LANES * $bits(sinr_side_t)),
      .DEPTH(ST_RECIP_OUT - (ST_RECIP_IN + 1))
  ) u_sinr_side_delay (
      .clk     (clk),
      .in_data (sinr_side),
      .out_data(sinr_side_out)
  );

  // RECIPROCAL
  logic [RECIP_OUT_W-1:0] recip_out[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_recip
    gmd_recip #(
        .IN_W (RECIP_IN_W),
        .OUT_W(RECIP_OUT_W)
    ) u_recip (
        .clk  (clk),
        .in_x (recip_in[l]),
        .out_y(recip_out[l])
    );
  end

  // OUTPUT STAGE
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (sinr_side_out[l].zero) out_sinr[l] <= '0;
      else if (sinr_side_out[l].largest) out_sinr[l] <= UFLOAT_MAX;
      else if (sinr_side_out[l].exp > SINR_EXP_W'(2 ** (FEXP_W - 1) - 1)) out_sinr[l] <= UFLOAT_MAX;
      else if (sinr_side_out[l].exp < -SINR_EXP_W'(2 ** (FEXP_W - 1))) out_sinr[l] <= '0;
      else
        out_sinr[l] <= '{
            exp: FEXP_W'(sinr_side_out[l].exp),
            mant: recip_out[l][RECIP_OUT_W-1-:FMANT_W]
        };
    end
  end

endmodule
