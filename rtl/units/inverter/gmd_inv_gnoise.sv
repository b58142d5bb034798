// Filtered noise of four rows of G from their aligned 24-bit components and the antenna variances.
module gmd_inv_gnoise
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned GROUPS = 2  // antenna blocks
) (
    input logic clk,
    input logic rst_n,
    input logic in_en,  // 4 or more cycles apart
    input logic [DIM-1:0][2*DIM*GROUPS-1:0][INV_MANT_W-1:0] in_rows,  // aligned, signed
    input mexp_t in_x,  // without the block exponent
    input logic [EXP_W-1:0] in_e,
    input logic [DIM*GROUPS-1:0][NOISE_W-1:0] in_vars,  // U0.32, held 2 cycles after in_en
    output gnoise_t [DIM-1:0] out_noise  // GNOISE_LATENCY after in_en
);

  localparam int unsigned ANTENNAS = DIM * GROUPS;
  localparam int unsigned ROW_COMPS = 2 * ANTENNAS;
  localparam int unsigned Q_W = NOISE_Q_FRAC + 2;  // signed, |q| <= 2^NOISE_Q_FRAC
  localparam int unsigned SQ_W = 2 * NOISE_Q_FRAC + 1;
  localparam int unsigned MAG_W = SQ_W + 1;  // q_re^2 + q_im^2
  localparam int unsigned TERM_W = MAG_W + NOISE_W;
  localparam int unsigned N_W = TERM_W + $clog2(ANTENNAS);
  localparam int unsigned P_LEN_W = $clog2(INV_MANT_W + 1);
  localparam int unsigned LEN_W = $clog2(N_W + 1);
  localparam int unsigned SCALED_W = INV_MANT_W + NOISE_Q_FRAC + 2;
  localparam int unsigned EXPONENT_W = GNOISE_EXP_W;
  localparam int unsigned T_MUL = 2;  // the products' operands are registered
  localparam int unsigned T_SUM = T_MUL + 3;  // the products are in place
  localparam int unsigned T_LEN = T_SUM + 1;
  localparam int unsigned T_TOP = T_LEN + 1;
  localparam int unsigned T_OUT = GNOISE_LATENCY - 1;
  localparam int signed EXP_BASE = -(2 * INV_FRAC + 2 * NOISE_Q_FRAC + NOISE_W + 1);
  localparam int signed EXP_LOWEST = 2 * MEXP_MIN + 2 + 1 + EXP_BASE;
  localparam int signed EXP_HIGHEST =
      2 * MEXP_MAX + 2 * INV_MANT_W + 2 * (2 ** EXP_W - 1) + N_W + 1 + EXP_BASE;

  if (T_OUT < T_TOP + 1) begin : g_latency_check
    $error("GNOISE_LATENCY is shorter than the noise pipeline");
  end
  if (T_OUT > T_TOP + 4) begin : g_hold_check
    $error("the rounded noise is overwritten before it is registered");
  end
  if (T_SUM > 5) begin : g_base_check
    $error("the exponent base is overwritten before the sum takes it");
  end
  if (EXP_LOWEST < -(2 ** (EXPONENT_W - 1)) || EXP_HIGHEST >= 2 ** (EXPONENT_W - 1))
  begin : g_range_check
    $error("a noise exponent does not fit gnoise_t");
  end

  typedef logic signed [EXPONENT_W-1:0] exponent_t;

  // ENABLES
  logic [T_OUT:0] stage_en;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_en[T_OUT:1] <= '0;
    else stage_en[T_OUT:1] <= stage_en[T_OUT-1:0];
  end

  assign stage_en[0] = in_en;

  // ROUNDING TO Q
  // Shifting m' x 2^NOISE_Q_FRAC right by p - 1 keeps one bit below q for the rounding.
  logic      [DIM-1:0][ROW_COMPS-1:0][Q_W-1:0] q;  // signed
  exponent_t [DIM-1:0]                         base_q;

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      for (int unsigned r = 0; r < DIM; r++) begin
        logic [INV_MANT_W-1:0] magnitude_or;
        logic [   P_LEN_W-1:0] length;
        magnitude_or = '0;
        for (int unsigned c = 0; c < ROW_COMPS; c++) begin
          magnitude_or |= in_rows[r][c][INV_MANT_W-1] ? ~in_rows[r][c] : in_rows[r][c];
        end
        length = '0;
        for (int unsigned b = 0; b < INV_MANT_W; b++) begin
          if (magnitude_or[b]) length = P_LEN_W'(b + 1);
        end
        base_q[r] <= exponent_t'(2 * int'(in_x) + 2 * int'(length) + 2 * int'(in_e) + EXP_BASE);
        for (int unsigned c = 0; c < ROW_COMPS; c++) begin
          logic signed [SCALED_W-1:0] scaled;
          logic signed [SCALED_W-1:0] halved;
          scaled = SCALED_W'($signed(in_rows[r][c])) <<< NOISE_Q_FRAC;
          if (length == '0) halved = scaled <<< 1;
          else halved = scaled >>> (length - 1'b1);
          q[r][c] <= Q_W'((halved + SCALED_W'(1)) >>> 1);
        end
      end
    end
  end

  // SQUARES
  logic      [DIM-1:0][ROW_COMPS-1:0][SQ_W-1:0] square;
  exponent_t [DIM-1:0]                          base_sq;

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      base_sq <= base_q;
      for (int unsigned r = 0; r < DIM; r++) begin
        for (int unsigned c = 0; c < ROW_COMPS; c++) begin
          // q^2 is at most 2^(2 NOISE_Q_FRAC), so the top bits of the square are always zero.
          /* verilator lint_off UNUSEDSIGNAL */
          logic signed [2*Q_W-1:0] product;
          /* verilator lint_on UNUSEDSIGNAL */
          product = $signed(q[r][c]) * $signed(q[r][c]);
          square[r][c] <= SQ_W'(product);
        end
      end
    end
  end

  // PRODUCTS WITH THE VARIANCES
  // The operand registers of the multipliers take a_ki and X_i' without an enable, so in_vars
  // must still hold T_MUL cycles after in_en.
  logic [DIM-1:0][ANTENNAS-1:0][TERM_W-1:0] term;

  for (genvar r = 0; r < DIM; r++) begin : g_row
    for (genvar i = 0; i < ANTENNAS; i++) begin : g_antenna
      logic        [ MAG_W-1:0] magnitude;
      logic signed [TERM_W+1:0] product;

      assign magnitude = MAG_W'(square[r][2*i]) + MAG_W'(square[r][2*i+1]);

      gmd_ldl_mul #(
          .A_W    (MAG_W + 1),
          .B_W    (NOISE_W + 1),
          .IN_REG (1'b1),
          .SPLIT_A(1'b1)
      ) u_mul (
          .clk    (clk),
          .a      ($signed({1'b0, magnitude})),
          .b      ($signed({1'b0, in_vars[i]})),
          .product(product)
      );

      assign term[r][i] = TERM_W'(product);

      // a_ki X_i' is below 2^TERM_W, so the top bits of the product are always zero.
      logic unused_product;
      assign unused_product = ^product[TERM_W+1:TERM_W];
    end
  end

  // SUM OVER THE ANTENNAS
  logic      [DIM-1:0][N_W-1:0] n_sum;
  exponent_t [DIM-1:0]          base_sum;

  always_ff @(posedge clk) begin
    if (stage_en[T_SUM]) begin
      base_sum <= base_sq;
      for (int unsigned r = 0; r < DIM; r++) begin
        logic [N_W-1:0] sum;
        sum = '0;
        for (int unsigned i = 0; i < ANTENNAS; i++) sum += N_W'(term[r][i]);
        n_sum[r] <= sum;
      end
    end
  end

  // BIT LENGTH AND TOP BITS
  logic      [DIM-1:0][LEN_W-1:0] n_len;
  logic      [DIM-1:0][  N_W-1:0] n_fix;
  logic      [DIM-1:0][FMANT_W:0] n_top;
  logic      [DIM-1:0][LEN_W-1:0] n_len_q;
  exponent_t [DIM-1:0]            base_len;
  exponent_t [DIM-1:0]            base_top;

  for (genvar r = 0; r < DIM; r++) begin : g_round
    always_ff @(posedge clk) begin
      if (stage_en[T_LEN]) begin
        logic [LEN_W-1:0] length;
        length = '0;
        for (int unsigned b = 0; b < N_W; b++) begin
          if (n_sum[r][b]) length = LEN_W'(b + 1);
        end
        n_fix[r]    <= n_sum[r];
        n_len[r]    <= length;
        base_len[r] <= base_sum[r];
      end
    end

    // The top FMANT_W + 1 bits keep one bit for the rounding, an exact left shift for short values.
    always_ff @(posedge clk) begin
      if (stage_en[T_TOP]) begin
        if (n_len[r] > LEN_W'(FMANT_W + 1)) begin
          n_top[r] <= (FMANT_W + 1)'(n_fix[r] >> (n_len[r] - LEN_W'(FMANT_W + 1)));
        end else begin
          n_top[r] <= (FMANT_W + 1)'(n_fix[r] << (LEN_W'(FMANT_W + 1) - n_len[r]));
        end
        n_len_q[r]  <= n_len[r];
        base_top[r] <= base_len[r];
      end
    end

    // ROUNDING
    always_ff @(posedge clk) begin
      if (stage_en[T_OUT]) begin
        logic      [FMANT_W:0] rounded;
        exponent_t             exponent;
        rounded  = (FMANT_W + 1)'(((FMANT_W + 2)'(n_top[r]) + 1'b1) >> 1);
        exponent = base_top[r] + exponent_t'(n_len_q[r]);
        if (rounded[FMANT_W]) begin
          rounded  = (FMANT_W + 1)'(2 ** (FMANT_W - 1));
          exponent = exponent + exponent_t'(1);
        end
        if (n_len_q[r] == '0) out_noise[r] <= '0;
        else out_noise[r] <= '{exp: exponent, mant: rounded[FMANT_W-1:0]};
      end
    end
  end

endmodule
