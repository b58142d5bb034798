// Filtered noise lambda |g_k|^2 of four rows of G from their aligned 24-bit components.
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
    input logic [P_W-1:0] in_lambda,
    output ufloat_t [DIM-1:0] out_noise  // GNOISE_LATENCY after in_en
);

  localparam int unsigned ROW_COMPS = 2 * DIM * GROUPS;
  localparam int unsigned Q_W = NOISE_Q_FRAC + 2;  // signed, |q| <= 2^NOISE_Q_FRAC
  localparam int unsigned SQ_W = 2 * NOISE_Q_FRAC + 1;
  localparam int unsigned TOTAL_W = SQ_W + $clog2(ROW_COMPS);
  localparam int unsigned N_W = TOTAL_W + P_W;
  localparam int unsigned P_LEN_W = $clog2(INV_MANT_W + 1);
  localparam int unsigned LEN_W = $clog2(N_W + 1);
  localparam int unsigned SCALED_W = INV_MANT_W + NOISE_Q_FRAC + 2;
  localparam int unsigned EXPONENT_W = INV_EXP_W + 4;
  localparam int unsigned T_MUL = 3;  // the product's operands are in place
  localparam int unsigned T_LEN = T_MUL + 3;  // the product is in place
  localparam int unsigned T_TOP = T_LEN + 1;
  localparam int unsigned T_OUT = GNOISE_LATENCY - 1;
  localparam int signed EXP_BASE = -(2 * INV_FRAC + 2 * NOISE_Q_FRAC + P_FRAC + 1);
  localparam ufloat_t UF_MAX = '{exp: 6'sd31, mant: 16'hffff};

  if (T_OUT < T_TOP + 1) begin : g_latency_check
    $error("GNOISE_LATENCY is shorter than the noise pipeline");
  end
  if (T_OUT > T_TOP + 4) begin : g_hold_check
    $error("the rounded noise is overwritten before it is registered");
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
  logic      [P_W-1:0]                         lambda_q;

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      lambda_q <= in_lambda;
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
        base_q[r] <= exponent_t'(2 * int'(in_x) + 2 * int'(length) + EXP_BASE);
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
  logic [DIM-1:0][ROW_COMPS-1:0][SQ_W-1:0] square;
  exponent_t [DIM-1:0] base_sq;
  logic [P_W-1:0] lambda_sq;

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      lambda_sq <= lambda_q;
      base_sq   <= base_q;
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

  // ROW SUMS
  logic [DIM-1:0][TOTAL_W-1:0] total;
  exponent_t [DIM-1:0] base_sum;
  logic [P_W-1:0] lambda_sum;

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      lambda_sum <= lambda_sq;
      base_sum   <= base_sq;
      for (int unsigned r = 0; r < DIM; r++) begin
        logic [TOTAL_W-1:0] sum;
        sum = '0;
        for (int unsigned c = 0; c < ROW_COMPS; c++) sum += TOTAL_W'(square[r][c]);
        total[r] <= sum;
      end
    end
  end

  // LAMBDA PRODUCT, BIT LENGTH AND TOP BITS
  logic      [DIM-1:0][LEN_W-1:0] n_len;
  logic      [DIM-1:0][  N_W-1:0] n_fix;
  logic      [DIM-1:0][FMANT_W:0] n_top;
  logic      [DIM-1:0][LEN_W-1:0] n_len_q;
  exponent_t [DIM-1:0]            base_len;
  exponent_t [DIM-1:0]            base_top;

  for (genvar r = 0; r < DIM; r++) begin : g_row
    logic signed [N_W+1:0] product;

    // Both operands are split and registered at the multiplier, because one 38 x 20 partial
    // product fed from the shared lambda register missed the ideal clock.
    gmd_ldl_mul #(
        .A_W    (TOTAL_W + 1),
        .B_W    (P_W + 1),
        .IN_REG (1'b1),
        .SPLIT_A(1'b1)
    ) u_mul (
        .clk    (clk),
        .a      ($signed({1'b0, total[r]})),
        .b      ($signed({1'b0, lambda_sum})),
        .product(product)
    );

    always_ff @(posedge clk) begin
      if (stage_en[T_LEN]) begin
        logic [LEN_W-1:0] length;
        length = '0;
        for (int unsigned b = 0; b < N_W; b++) begin
          if (product[b]) length = LEN_W'(b + 1);
        end
        n_fix[r]    <= N_W'(product);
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

    // ROUNDING AND CLAMPS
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
        if (n_len_q[r] == '0 || exponent < -32) out_noise[r] <= '0;
        else if (exponent > 31) out_noise[r] <= UF_MAX;
        else begin
          out_noise[r].exp  <= FEXP_W'(exponent);
          out_noise[r].mant <= rounded[FMANT_W-1:0];
        end
      end
    end

    // L s is below 2^N_W, so the top bits of the product are always zero.
    logic unused_product;
    assign unused_product = ^product[N_W+1:N_W];
  end

endmodule
