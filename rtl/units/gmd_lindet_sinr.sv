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
  localparam int unsigned ST_V = ST_T + 2;
  localparam int unsigned ST_RECIP_IN = ST_V + 4;
  localparam int unsigned ST_RECIP_OUT = ST_RECIP_IN + RECIP_LATENCY;

  if (ST_RECIP_OUT + 1 != LATENCY) begin : g_latency_check
    $error("gmd_lindet_sinr: stage counts do not match LATENCY");
  end

  // DATAPATH WIDTHS
  localparam int unsigned T_SUM_W = PROD_W + 3;
  localparam int unsigned V_W = 50;  // U2.48
  localparam int unsigned V_FRAC = 48;
  localparam int unsigned V_SUM_W = V_W + 2;
  localparam int unsigned V_MANT_W = 16;
  localparam int unsigned BITLEN_W = 6;
  localparam int unsigned W_W = 2 * FMANT_W + V_MANT_W;
  localparam int unsigned RECIP_IN_W = 30;
  localparam int unsigned RECIP_OUT_W = 20;
  localparam int unsigned SINR_EXP_W = 10;
  localparam int unsigned SHIFT_W = 8;

  localparam int signed T_SHIFT_OFFSET = V_FRAC - 2 * CPL_W - VAR_FRAC;
  localparam int signed NOISE_SHIFT_OFFSET = V_FRAC - (FMANT_W - 1);
  localparam int signed SINR_EXP_OFFSET = 94;

  localparam logic [V_W-1:0] V_MAX = {V_W{1'b1}};
  localparam ufloat_t UFLOAT_MAX = '{exp: {1'b0, {(FEXP_W - 1) {1'b1}}}, mant: {FMANT_W{1'b1}}};

  function automatic logic [BITLEN_W-1:0] bitlen(input logic [63:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) length = BITLEN_W'(i + 1);
    end
    return length;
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
  ufloat_t [LANES-1:0] noise_v;
  ufloat_t [LANES-1:0] bias_x;
  logic    [LANES-1:0] row_zero_x;

  gmd_ldl_delay #(
      .W    (LANES * UFLOAT_W),
      .DEPTH(NOISE_LEAD + ST_T)
  ) u_noise_delay (
      .clk     (clk),
      .in_data (in_noise),
      .out_data(noise_v)
  );

  always_ff @(posedge clk) begin
    bias_x     <= in_bias_late;
    row_zero_x <= in_row_zero;
  end

  // RESIDUAL VARIANCE
  logic [       V_W:0] noise_term[LANES];  // clamped to 2^50
  logic [       V_W:0] t_term    [LANES];  // clamped to 2^50
  logic [     V_W-1:0] v_value   [LANES];
  logic [     V_W-1:0] v_norm_in [LANES];
  logic [BITLEN_W-1:0] v_len     [LANES];
  logic [   LANES-1:0] v_zero;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_v
    logic signed [SHIFT_W-1:0] noise_shift;
    logic        [       63:0] noise_wide;
    logic signed [SHIFT_W-1:0] t_shift;
    logic        [       63:0] t_wide;
    logic        [V_SUM_W-1:0] v_sum;

    assign noise_shift = SHIFT_W'($signed(noise_v[l].exp)) + SHIFT_W'(NOISE_SHIFT_OFFSET);
    assign t_shift = SHIFT_W'(T_SHIFT_OFFSET) - SHIFT_W'({in_sh, 1'b0});

    // A noise shift above 50 gives at least 2^50 for any nonzero mantissa, as 50 does.
    always_comb begin
      if (noise_shift > SHIFT_W'(V_W)) noise_wide = 64'(noise_v[l].mant) << V_W;
      else noise_wide = 64'(noise_v[l].mant) << noise_shift;
      if (t_shift >= 0) t_wide = 64'(t_sum[l]) << t_shift;
      else t_wide = 64'(t_sum[l]) >> (-t_shift);
    end

    always_ff @(posedge clk) begin
      noise_term[l] <= (noise_wide >= (64'(1) << V_W)) ? (V_W + 1)'(1) << V_W : (V_W + 1)'(noise_wide);
      t_term[l] <= (t_wide >= (64'(1) << V_W)) ? (V_W + 1)'(1) << V_W : (V_W + 1)'(t_wide);
    end

    assign v_sum = V_SUM_W'(noise_term[l]) + V_SUM_W'(t_term[l]);

    always_ff @(posedge clk) begin
      v_value[l] <= (v_sum[V_SUM_W-1:V_W] != '0) ? V_MAX : v_sum[V_W-1:0];
    end

    always_ff @(posedge clk) begin
      v_norm_in[l] <= v_value[l];
      v_len[l]     <= bitlen(64'(v_value[l]));
      v_zero[l]    <= (v_value[l] == '0);
    end
  end

  // BETA SQUARED TIMES V
  logic [  V_MANT_W-1:0] v_mant  [LANES];
  logic [ 2*FMANT_W-1:0] bias_sq [LANES];
  logic [       W_W-1:0] w_value [LANES];
  logic [RECIP_IN_W-1:0] recip_in[LANES];
  logic [  BITLEN_W-1:0] w_len   [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_w
    // The normalized values sit in the low bits of the shifted ones.
    // verilator lint_off UNUSEDSIGNAL
    logic [     V_W-1:0] v_shifted;
    logic [     W_W-1:0] w_shifted;
    // verilator lint_on UNUSEDSIGNAL
    logic [BITLEN_W-1:0] w_bits;

    always_comb begin
      if (v_len[l] <= BITLEN_W'(V_MANT_W))
        v_shifted = v_norm_in[l] << (BITLEN_W'(V_MANT_W) - v_len[l]);
      else v_shifted = v_norm_in[l] >> (v_len[l] - BITLEN_W'(V_MANT_W));
    end

    always_ff @(posedge clk) begin
      v_mant[l]  <= V_MANT_W'(v_shifted);
      bias_sq[l] <= in_bias[l].mant * in_bias[l].mant;
    end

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
    logic                         largest;  // V = 0
    logic signed [SINR_EXP_W-1:0] exp;
  } sinr_side_t;

  sinr_side_t [   LANES-1:0] sinr_side;
  sinr_side_t [   LANES-1:0] sinr_side_out;
  logic       [   LANES-1:0] v_zero_x;
  logic       [BITLEN_W-1:0] v_len_x       [LANES];

  gmd_ldl_delay #(
      .W    (LANES),
      .DEPTH(ST_RECIP_IN - (ST_V + 1))
  ) u_v_zero_delay (
      .clk     (clk),
      .in_data (v_zero),
      .out_data(v_zero_x)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane_v_len
    gmd_ldl_delay #(
        .W    (BITLEN_W),
        .DEPTH(ST_RECIP_IN - (ST_V + 1))
    ) u_v_len_delay (
        .clk     (clk),
        .in_data (v_len[l]),
        .out_data(v_len_x[l])
    );
  end

  // A lane without gain is zero even beside V = 0, because lambda [P^-1]_kk can round to a little
  // below 1 in the inverter and leave a large bias.
  for (genvar l = 0; l < LANES; l++) begin : g_lane_sinr_side
    logic signed [SINR_EXP_W-1:0] bias_exp_twice;

    assign bias_exp_twice = SINR_EXP_W'($signed(bias_x[l].exp)) <<< 1;

    always_ff @(posedge clk) begin
      sinr_side[l].zero <= row_zero_x[l] || (bias_x[l].mant == '0);
      sinr_side[l].largest <= v_zero_x[l];
      sinr_side[l].exp <= SINR_EXP_W'(SINR_EXP_OFFSET) - SINR_EXP_W'(w_len[l]) - bias_exp_twice
          - SINR_EXP_W'(v_len_x[l]);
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
