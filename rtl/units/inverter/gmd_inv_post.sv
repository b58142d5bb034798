// Bias, SINR, V-BLAST order and weak-stream flag from the diagonals of P and P^-1.
module gmd_inv_post
  import gmd_pkg::*;
  import gmd_ldl_pkg::bitlen;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W       = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,  // SPACING cycles apart
    input logic [NUM_STREAMS-1:0][INV_MANT_W-1:0] in_diag_mant,  // signed
    input logic [NUM_STREAMS-1:0][INV_EXP_W-1:0] in_diag_exp,  // signed
    input logic [NUM_STREAMS-1:0][P_W-1:0] in_diag_p,  // P_kk, unsigned
    input logic [P_W-1:0] in_lambda,
    input logic [STREAM_CNT_W-1:0] in_num_streams,
    input logic [ILL_SHIFT_W-1:0] in_ill_shift,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    output ufloat_t [NUM_STREAMS-1:0] out_bias,
    output ufloat_t [NUM_STREAMS-1:0] out_sinr,
    output logic [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] out_order,
    output logic out_ill,  // noise enhancement >= 2^s
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned LATENCY = gmd_ldl_pkg::POST_LATENCY;
  localparam int unsigned LANES =
      (NUM_STREAMS < gmd_ldl_pkg::POST_LANES) ? NUM_STREAMS : gmd_ldl_pkg::POST_LANES;
  localparam int unsigned SLOTS = (NUM_STREAMS + LANES - 1) / LANES;
  localparam int unsigned T_FRAC = 40;  // fraction bits of t = lambda [P^-1]_kk
  localparam int unsigned T_W = T_FRAC + 1;
  localparam int unsigned X_W = 30;  // reciprocal input
  localparam int unsigned Y_W = 20;  // reciprocal output
  localparam int unsigned PROD_W = P_W + 1 + INV_MANT_W;
  localparam int unsigned KEY_EXP_W = 9;
  localparam int unsigned KEY_MANT_W = INV_MANT_W - 1;
  localparam int unsigned KEY_W = 1 + KEY_EXP_W + KEY_MANT_W;
  localparam int unsigned LEN_W = gmd_ldl_pkg::SHIFT_W;
  localparam int unsigned T_SHIFT = 12;  // 52 fraction bits of lambda m, less T_FRAC
  localparam int unsigned LIMIT_W = INV_EXP_W + 2;
  localparam int unsigned WEAK_BASE = 53;  // P_kk m 2^(x - 52) is the noise enhancement
  localparam int unsigned T_WEAK = 3;  // weak-stream compare of a lane
  localparam int unsigned T_RECIP = 5;  // reciprocal input stage of a lane
  localparam int unsigned T_RECIP_W = T_RECIP + 1;
  localparam int unsigned SHIFT_COPIES = 2;
  localparam int unsigned T_RATIO = T_RECIP + 13;
  localparam int unsigned T_PACK = T_RATIO + 2;  // result written, one cycle before it shows
  localparam int unsigned LAST = LATENCY;
  localparam int unsigned SORT_DONE = 1 + (NUM_STREAMS + 1) / 2;
  localparam ufloat_t UF_MAX = '{exp: 6'sd31, mant: 16'hffff};
  localparam ufloat_t UF_ONE = '{exp: 6'sd0, mant: 16'h8000};

  typedef logic [LEN_W-1:0] len_t;

  // SLOT TIMING
  // Slot s feeds streams LANES s to LANES s + LANES - 1 into the lanes s cycles after in_valid.
  logic [LAST:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) slot[LAST:1] <= '0;
    else slot[LAST:1] <= slot[LAST-1:0];
  end

  assign slot[0]   = in_valid;
  assign out_valid = slot[LATENCY];

  gmd_ldl_delay #(
      .W    (TAG_W),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(out_tag)
  );

  // HELD INPUTS
  logic [ NUM_STREAMS-1:0][INV_MANT_W-1:0] mant_hold;
  logic [ NUM_STREAMS-1:0][ INV_EXP_W-1:0] exp_hold;
  logic [ NUM_STREAMS-1:0][       P_W-1:0] diag_hold;
  logic [         P_W-1:0]                 lambda_hold;
  logic [STREAM_CNT_W-1:0]                 count_hold;
  logic [STREAM_CNT_W-1:0]                 count_out;
  logic [ ILL_SHIFT_W-1:0]                 shift_hold;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_hold   <= in_diag_mant;
      exp_hold    <= in_diag_exp;
      diag_hold   <= in_diag_p;
      lambda_hold <= in_lambda;
      count_hold  <= in_num_streams;
      shift_hold  <= in_ill_shift;
    end
  end

  gmd_ldl_delay #(
      .W    (STREAM_CNT_W),
      .DEPTH(T_PACK - 1)
  ) u_count_delay (
      .clk     (clk),
      .in_data (count_hold),
      .out_data(count_out)
  );

  // WEAK STREAMS
  logic [NUM_STREAMS-1:0] weak_stream;

  assign out_ill = |weak_stream;

  // ORDER KEYS
  logic [NUM_STREAMS-1:0][KEY_W-1:0] key;
  logic                              key_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) key_valid <= 1'b0;
    else key_valid <= in_valid;
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_key
    logic signed [INV_MANT_W-1:0] mant;
    logic signed [ INV_EXP_W-1:0] exp;
    len_t                         mant_len;
    logic        [ KEY_EXP_W-1:0] key_exp;

    assign mant     = in_diag_mant[k];
    assign exp      = in_diag_exp[k];
    assign mant_len = bitlen(128'(mant));
    assign key_exp  = KEY_EXP_W'(exp) + KEY_EXP_W'(mant_len) + KEY_EXP_W'(1 << (INV_EXP_W - 1));

    always_ff @(posedge clk) begin
      if (k >= int'(in_num_streams)) key[k] <= '1;
      else if (mant <= 0) key[k] <= '0;
      else key[k] <= {1'b0, key_exp, KEY_MANT_W'(mant << (LEN_W'(KEY_MANT_W) - mant_len))};
    end
  end

  logic [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] order;

  // The slot timing above already times the order.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     order_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  gmd_sort_net #(
      .N    (NUM_STREAMS),
      .KEY_W(KEY_W),
      .IDX_W(STREAM_IDX_W)
  ) u_sort (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (key_valid),
      .in_key   (key),
      .out_valid(order_valid),
      .out_index(order)
  );

  gmd_ldl_delay #(
      .W    (NUM_STREAMS * STREAM_IDX_W),
      .DEPTH(LATENCY - SORT_DONE)
  ) u_order_delay (
      .clk     (clk),
      .in_data (order),
      .out_data(out_order)
  );

  // LANES
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [ INV_MANT_W-1:0] lane_mant;
    logic signed [  INV_EXP_W-1:0] lane_exp;
    logic        [        P_W-1:0] lane_lambda;
    logic        [        P_W-1:0] lane_diag;
    logic        [ILL_SHIFT_W-1:0] lane_shift;

    always_comb begin
      lane_mant   = in_diag_mant[l];
      lane_exp    = in_diag_exp[l];
      lane_lambda = in_lambda;
      lane_diag   = in_diag_p[l];
      lane_shift  = in_ill_shift;
      for (int s = 1; s < int'(SLOTS); s++) begin
        if (slot[s] && s * LANES + l < NUM_STREAMS) begin
          lane_mant   = mant_hold[s*LANES+l];
          lane_exp    = exp_hold[s*LANES+l];
          lane_lambda = lambda_hold;
          lane_diag   = diag_hold[s*LANES+l];
          lane_shift  = shift_hold;
        end
      end
    end

    // t = lambda m 2^(x - 52)
    logic signed [   PROD_W-1:0] product;
    logic signed [INV_EXP_W-1:0] exp_q;
    logic signed [INV_EXP_W-1:0] exp_p;
    logic                        positive_q;
    logic                        positive_p;

    gmd_ldl_mul #(
        .A_W(INV_MANT_W),
        .B_W(P_W + 1)
    ) u_mul_t (
        .clk    (clk),
        .a      (lane_mant),
        .b      ($signed({1'b0, lane_lambda})),
        .product(product)
    );

    always_ff @(posedge clk) begin
      exp_q      <= lane_exp;
      positive_q <= lane_mant > 0;
      exp_p      <= exp_q;
      positive_p <= positive_q;
    end

    // WEAK-STREAM COMPARE
    // The stream counts when bitlen(P_kk m) reaches limit = 53 + s - x, that is when the
    // product has a bit at limit - 1 or above, or when the limit is 0 or less, even for a zero
    // product. The mask of those bits is decoded while the product forms.
    logic signed [ PROD_W-1:0] diag_product;
    logic signed [LIMIT_W-1:0] limit_q;
    logic        [ PROD_W-1:0] reach_mask;
    logic                      reach_all;
    logic                      weak_fix;
    logic                      weak_p;

    gmd_ldl_mul #(
        .A_W(INV_MANT_W),
        .B_W(P_W + 1)
    ) u_mul_diag (
        .clk    (clk),
        .a      (lane_mant),
        .b      ($signed({1'b0, lane_diag})),
        .product(diag_product)
    );

    always_ff @(posedge clk) begin
      limit_q   <= LIMIT_W'(WEAK_BASE) + LIMIT_W'(lane_shift) - LIMIT_W'(lane_exp);
      reach_all <= limit_q <= 0;
      for (int b = 0; b < int'(PROD_W); b++) reach_mask[b] <= LIMIT_W'(b + 1) >= limit_q;
      weak_fix <= positive_p && (reach_all || |(PROD_W'(diag_product) & reach_mask));
    end

    gmd_ldl_delay #(
        .W    (1),
        .DEPTH(T_PACK - T_WEAK)
    ) u_weak_delay (
        .clk     (clk),
        .in_data (weak_fix),
        .out_data(weak_p)
    );

    // FIXED-POINT T
    logic        [ PROD_W-1:0] product_q;
    len_t                      product_len;
    logic signed [INV_EXP_W:0] shift_q;
    logic                      positive_l;
    logic        [    T_W-1:0] t_fix;

    always_ff @(posedge clk) begin
      product_q   <= PROD_W'(product);
      product_len <= bitlen(128'(PROD_W'(product)));
      shift_q     <= (INV_EXP_W + 1)'(exp_p) - (INV_EXP_W + 1)'(T_SHIFT);
      positive_l  <= positive_p;
    end

    logic [255:0] product_wide;

    assign product_wide = 256'(product_q);

    localparam logic signed [INV_EXP_W+1:0] T_LIMIT = (INV_EXP_W + 2)'(T_FRAC);

    logic signed [INV_EXP_W+1:0] t_len_raw;

    assign t_len_raw = $signed((INV_EXP_W + 2)'(product_len)) + (INV_EXP_W + 2)'(shift_q);

    // A value that reaches bit T_FRAC is saturated to 1.0, which gives the t >= 1 result.
    always_ff @(posedge clk) begin
      if (!positive_l) t_fix <= '0;
      else if (product_len != 0 && t_len_raw > T_LIMIT) t_fix <= T_W'(1) << T_FRAC;
      else if (shift_q > 0) t_fix <= T_W'(product_wide << shift_q);
      else t_fix <= T_W'(product_wide >> (-shift_q));
    end

    // 1 - T, LENGTHS AND RECIPROCAL INPUTS
    logic [T_W-1:0] w_next;
    len_t           t_len_next;
    len_t           w_len_next;
    len_t           t_len;
    len_t           w_len;
    logic           t_zero;
    logic           t_large;
    logic [X_W-1:0] x_t;
    logic [T_W-1:0] w_fix;
    len_t           w_shift    [SHIFT_COPIES];
    logic [X_W-1:0] x_w;

    assign w_next     = (T_W'(1) << T_FRAC) - t_fix;
    assign t_len_next = bitlen(128'(t_fix));
    assign w_len_next = bitlen(128'(w_next));

    always_ff @(posedge clk) begin
      t_len   <= t_len_next;
      w_len   <= w_len_next;
      t_zero  <= t_fix == '0;
      t_large <= t_fix[T_FRAC];
      x_t     <= X_W'((t_fix << (LEN_W'(T_FRAC) - t_len_next)) >> (T_FRAC - X_W));
      w_fix   <= w_next;
      for (int c = 0; c < int'(SHIFT_COPIES); c++) w_shift[c] <= LEN_W'(T_FRAC) - w_len_next;
    end

    // The subtraction, leading-one count and shift of 1 - t do not fit one cycle, so x_w
    // comes a cycle after x_t and its reciprocal takes one cycle of the bias delay. Each half
    // of x_w reads its own copy of the shift.
    localparam int unsigned HALF_W = X_W / 2;

    always_ff @(posedge clk) begin
      x_w[X_W-1:HALF_W] <= (X_W - HALF_W)'((w_fix << w_shift[0]) >> (T_FRAC - X_W + HALF_W));
      x_w[HALF_W-1:0]   <= HALF_W'((w_fix << w_shift[1]) >> (T_FRAC - X_W));
    end

    // RECIPROCALS
    logic [Y_W-1:0] y_t;

    // The bias mantissa keeps the top FMANT_W bits of its reciprocal.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Y_W-1:0] y_w;
    /* verilator lint_on UNUSEDSIGNAL */

    gmd_recip #(
        .IN_W (X_W),
        .OUT_W(Y_W)
    ) u_recip_t (
        .clk  (clk),
        .in_x (x_t),
        .out_y(y_t)
    );

    gmd_recip #(
        .IN_W (X_W),
        .OUT_W(Y_W)
    ) u_recip_w (
        .clk  (clk),
        .in_x (x_w),
        .out_y(y_w)
    );

    // SINR = (1 - t) / t
    logic [X_W-1:0] x_w_d;

    // The top two product bits are always zero because both operands are unsigned.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [X_W+Y_W+1:0] ratio;
    /* verilator lint_on UNUSEDSIGNAL */

    gmd_ldl_delay #(
        .W    (X_W),
        .DEPTH(T_RATIO - T_RECIP_W)
    ) u_xw_delay (
        .clk     (clk),
        .in_data (x_w),
        .out_data(x_w_d)
    );

    gmd_ldl_mul #(
        .A_W(X_W + 1),
        .B_W(Y_W + 1)
    ) u_mul_ratio (
        .clk    (clk),
        .a      ($signed({1'b0, x_w_d})),
        .b      ($signed({1'b0, y_t})),
        .product(ratio)
    );

    // PACK
    len_t               t_len_p;
    len_t               w_len_p;
    logic               t_zero_p;
    logic               t_large_p;
    logic [FMANT_W-1:0] bias_mant;

    gmd_ldl_delay #(
        .W    (2 * LEN_W + 2),
        .DEPTH(T_PACK - T_RECIP)
    ) u_flag_delay (
        .clk     (clk),
        .in_data ({t_len, w_len, t_zero, t_large}),
        .out_data({t_len_p, w_len_p, t_zero_p, t_large_p})
    );

    gmd_ldl_delay #(
        .W    (FMANT_W),
        .DEPTH(T_PACK - T_RATIO - 1)
    ) u_bias_delay (
        .clk     (clk),
        .in_data (y_w[Y_W-1-:FMANT_W]),
        .out_data(bias_mant)
    );

    logic        [X_W+Y_W-1:0] ratio_u;
    logic                      ratio_top;
    logic signed [  LEN_W+1:0] sinr_exp;
    logic signed [  LEN_W+1:0] bias_exp;
    ufloat_t                   sinr_value;
    ufloat_t                   bias_value;

    // The ratio lies in [2^(X_W+Y_W-2), 2^(X_W+Y_W)), so its length is one of two values.
    assign ratio_u = (X_W + Y_W)'(ratio);
    assign ratio_top = ratio_u[X_W+Y_W-1];
    assign sinr_exp = $signed(
        {2'b0, w_len_p}
    ) - $signed(
        {2'b0, t_len_p}
    ) + (ratio_top ? '0 : -(LEN_W + 2)'(1));
    assign bias_exp = (LEN_W + 2)'(T_FRAC) - $signed({2'b0, w_len_p});

    always_comb begin
      if (sinr_exp > (LEN_W + 2)'(31)) sinr_value = UF_MAX;
      else if (sinr_exp < -(LEN_W + 2)'(32)) sinr_value = '0;
      else begin
        sinr_value.exp  = FEXP_W'(sinr_exp);
        sinr_value.mant = ratio_top ? ratio_u[X_W+Y_W-1-:FMANT_W] : ratio_u[X_W+Y_W-2-:FMANT_W];
      end

      if (bias_exp > (LEN_W + 2)'(31)) bias_value = UF_MAX;
      else begin
        bias_value.exp  = FEXP_W'(bias_exp);
        bias_value.mant = bias_mant;
      end
    end

    // RESULTS OF THE LANE'S STREAMS
    for (genvar s = 0; s < SLOTS; s++) begin : g_stream
      localparam int unsigned K = s * LANES + l;

      if (K < NUM_STREAMS) begin : g_used
        always_ff @(posedge clk) begin
          if (slot[T_PACK+s]) begin
            weak_stream[K] <= K < int'(count_out) && weak_p;
            if (K >= int'(count_out) || t_large_p) begin
              out_sinr[K] <= '0;
              out_bias[K] <= '0;
            end else if (t_zero_p) begin
              out_sinr[K] <= UF_MAX;
              out_bias[K] <= UF_ONE;
            end else begin
              out_sinr[K] <= sinr_value;
              out_bias[K] <= bias_value;
            end
          end
        end
      end
    end
  end

endmodule
