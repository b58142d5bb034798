// Bias, SINR and V-BLAST order from the diagonal of P^-1.
module gmd_inv_post
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W       = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic    [ NUM_STREAMS-1:0][  INV_MANT_W-1:0] in_diag_mant,    // signed
    input  logic    [ NUM_STREAMS-1:0][   INV_EXP_W-1:0] in_diag_exp,     // signed
    input  logic    [         P_W-1:0]                   in_lambda,
    input  logic    [STREAM_CNT_W-1:0]                   in_num_streams,
    input  logic    [       TAG_W-1:0]                   in_tag,
    output logic                                         out_valid,
    output ufloat_t [ NUM_STREAMS-1:0]                   out_bias,
    output ufloat_t [ NUM_STREAMS-1:0]                   out_sinr,
    output logic    [ NUM_STREAMS-1:0][STREAM_IDX_W-1:0] out_order,
    output logic    [       TAG_W-1:0]                   out_tag
);

  localparam int unsigned LATENCY = 22;
  localparam int unsigned T_FRAC = 40;  // fraction bits of t = lambda [P^-1]_kk
  localparam int unsigned T_W = T_FRAC + 1;
  localparam int unsigned X_W = 30;  // reciprocal input
  localparam int unsigned Y_W = 20;  // reciprocal output
  localparam int unsigned PROD_W = P_W + 1 + INV_MANT_W;
  localparam int unsigned KEY_EXP_W = 9;
  localparam int unsigned KEY_MANT_W = INV_MANT_W - 1;
  localparam int unsigned KEY_W = 1 + KEY_EXP_W + KEY_MANT_W;
  localparam int unsigned LEN_W = 7;
  localparam int unsigned T_SHIFT = 12;  // 52 fraction bits of lambda m, less T_FRAC
  localparam int unsigned T_RECIP = 6;  // reciprocal input stage
  localparam int unsigned T_PACK = T_RECIP + 13 + 2;
  localparam int unsigned SORT_DONE = 1 + NUM_STREAMS;
  localparam ufloat_t UF_MAX = '{exp: 6'sd31, mant: 16'hffff};
  localparam ufloat_t UF_ONE = '{exp: 6'sd0, mant: 16'h8000};

  typedef logic [LEN_W-1:0] len_t;

  function automatic len_t bitlen(input logic [127:0] value);
    len_t length;
    length = '0;
    for (int b = 0; b < 128; b++) begin
      if (value[b]) length = LEN_W'(b + 1);
    end
    return length;
  endfunction

  // CONTROL PIPELINE
  logic [LATENCY:1] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-1:1], in_valid};
  end

  assign out_valid = valid_pipe[LATENCY];

  logic [STREAM_CNT_W-1:0] num_streams_out;

  gmd_ldl_delay #(
      .W    (STREAM_CNT_W),
      .DEPTH(LATENCY - 1)
  ) u_count_delay (
      .clk     (clk),
      .in_data (in_num_streams),
      .out_data(num_streams_out)
  );

  gmd_ldl_delay #(
      .W    (TAG_W),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(out_tag)
  );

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

  // The valid pipeline above already times the order.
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

  // PER-STREAM BIAS AND SINR
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    logic signed [   PROD_W-1:0] product;
    logic signed [INV_EXP_W-1:0] exp_q;
    logic signed [INV_EXP_W-1:0] exp_p;
    logic                        positive_q;
    logic                        positive_p;

    // t = lambda m 2^(x - 52)
    gmd_ldl_mul #(
        .A_W(INV_MANT_W),
        .B_W(P_W + 1)
    ) u_mul_t (
        .clk    (clk),
        .a      (in_diag_mant[k]),
        .b      ($signed({1'b0, in_lambda})),
        .product(product)
    );

    always_ff @(posedge clk) begin
      exp_q      <= in_diag_exp[k];
      positive_q <= $signed(in_diag_mant[k]) > 0;
      exp_p      <= exp_q;
      positive_p <= positive_q;
    end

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

    // 1 - T AND LENGTHS
    logic [T_W-1:0] w_fix;
    logic [T_W-1:0] w_next;
    len_t           t_len;
    len_t           w_len;
    logic           t_zero;
    logic           t_large;

    assign w_next = (T_W'(1) << T_FRAC) - t_fix;

    always_ff @(posedge clk) begin
      w_fix   <= w_next;
      t_len   <= bitlen(128'(t_fix));
      w_len   <= bitlen(128'(w_next));
      t_zero  <= t_fix == '0;
      t_large <= t_fix[T_FRAC];
    end

    // RECIPROCALS
    logic [T_W-1:0] t_keep;
    logic [X_W-1:0] x_t;
    logic [X_W-1:0] x_w;
    logic [Y_W-1:0] y_t;

    // The bias mantissa keeps the top FMANT_W bits of its reciprocal.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Y_W-1:0] y_w;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      t_keep <= t_fix;
    end

    always_ff @(posedge clk) begin
      x_t <= X_W'((t_keep << (LEN_W'(T_FRAC) - t_len)) >> (T_FRAC - X_W));
      x_w <= X_W'((w_fix << (LEN_W'(T_FRAC) - w_len)) >> (T_FRAC - X_W));
    end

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
        .DEPTH(13)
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
    len_t t_len_p;
    len_t w_len_p;
    logic t_zero_p;
    logic t_large_p;
    logic [FMANT_W-1:0] bias_mant;

    gmd_ldl_delay #(
        .W    (2 * LEN_W + 2),
        .DEPTH(T_PACK - 5)
    ) u_flag_delay (
        .clk     (clk),
        .in_data ({t_len, w_len, t_zero, t_large}),
        .out_data({t_len_p, w_len_p, t_zero_p, t_large_p})
    );

    gmd_ldl_delay #(
        .W    (FMANT_W),
        .DEPTH(2)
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
    logic                      used;

    // The ratio lies in [2^(X_W+Y_W-2), 2^(X_W+Y_W)), so its length is one of two values.
    assign ratio_u = (X_W + Y_W)'(ratio);
    assign ratio_top = ratio_u[X_W+Y_W-1];
    assign sinr_exp = $signed(
        {2'b0, w_len_p}
    ) - $signed(
        {2'b0, t_len_p}
    ) + (ratio_top ? '0 : -(LEN_W + 2)'(1));
    assign bias_exp = (LEN_W + 2)'(T_FRAC) - $signed({2'b0, w_len_p});
    assign used = k < int'(num_streams_out);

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

    always_ff @(posedge clk) begin
      if (!used || t_large_p) begin
        out_sinr[k] <= '0;
        out_bias[k] <= '0;
      end else if (t_zero_p) begin
        out_sinr[k] <= UF_MAX;
        out_bias[k] <= UF_ONE;
      end else begin
        out_sinr[k] <= sinr_value;
        out_bias[k] <= bias_value;
      end
    end
  end

endmodule
