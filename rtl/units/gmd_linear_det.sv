// Unbiased MMSE estimates with soft interference cancellation and per-vector SINRs.
module gmd_linear_det
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic          clk,
    input logic          rst_n,
          gmd_det_if.dst det,
          gmd_est_if.src est
);

  // STATE LAYOUT
  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned BLOCK_W = mmse_block_w(NUM_RX);
  localparam int unsigned G_EXP_LSB = 2 * G_MANT_W * NUM_RX;
  localparam int unsigned BIAS_LSB = G_EXP_LSB + G_EXP_W;
  localparam int unsigned NOISE_LSB = BIAS_LSB + UFLOAT_W;
  localparam int unsigned CPL_LSB = LANES * BLOCK_W;
  localparam int unsigned PAIRS_0 = cpl_pairs(NUM_STREAMS, 0);
  localparam int unsigned PAIRS_1 = cpl_pairs(NUM_STREAMS, 1);
  localparam int unsigned WORD_PAIRS = PAIRS_0;  // word 0 never holds fewer pairs than word 1
  localparam int unsigned ILL_BIT = CPL_LSB + CPL_SH_W + CPL_PAIR_W * PAIRS_1 + 3 * NUM_STREAMS;

  // STAGES
  // Stage n is the register that holds a half n cycles after it was on det.
  localparam int unsigned LATENCY = LIN_LATENCY;
  localparam int unsigned ST_SUM = 6;  // A
  localparam int unsigned ST_S = ST_SUM + 2;  // s, after the two-stage rounding
  localparam int unsigned ST_SELECT = SOFT_LATENCY;  // coupling terms of the half's lanes
  localparam int unsigned ST_WORD_MAG = ST_SELECT - 3;  // coupling magnitudes of one word
  localparam int unsigned ST_PROD = ST_SELECT + 1;
  localparam int unsigned ST_C = ST_PROD + 4;  // C
  localparam int unsigned ST_R = ST_C + 2;  // rnd(C, 5 + c_sh)
  localparam int unsigned ST_Z = ST_R + 1;
  localparam int unsigned ST_BIAS_PROD = ST_Z + 1;
  localparam int unsigned ST_X = ST_BIAS_PROD + 2;  // unbiased estimate

  // DATAPATH WIDTHS
  localparam int unsigned IQ_FRAC = IQ_W - 1;
  localparam int unsigned G_PROD_W = G_MANT_W + IQ_W;
  localparam int unsigned G_TERM_W = G_PROD_W + 1;
  localparam int unsigned G_SUM_W = G_TERM_W + 3;  // A, eight terms
  localparam int unsigned S_W = 24;  // Q5.19
  localparam int unsigned S_FRAC = 19;
  localparam int unsigned OTHERS = NUM_STREAMS - 1;
  localparam int unsigned TERMS = MAX_STREAMS;  // the sums are eight wide in every build
  localparam int unsigned C_PROD_W = CPL_W + XBAR_W;
  localparam int unsigned C_TERM_W = C_PROD_W + 1;
  localparam int unsigned C_SUM_W = C_TERM_W + 3;  // C
  localparam int unsigned R_W = C_SUM_W - 4;  // rnd(C, 5 + c_sh) never saturates here
  localparam int unsigned Z_W = S_W;
  localparam int unsigned BIAS_PROD_W = Z_W + FMANT_W;
  localparam int unsigned SQ_W = 2 * CPL_W - 1;  // one squared component, at most 2^18
  localparam int unsigned MAG_W = SQ_W + 1;
  localparam int unsigned T_PROD_W = MAG_W + VAR_W;
  localparam int unsigned SHIFT_W = 8;

  localparam int signed G_SHIFT_OFFSET = S_FRAC - G_FRAC - IQ_FRAC;
  localparam int signed BIAS_SHIFT_OFFSET = EST_FRAC - S_FRAC - (FMANT_W - 1);
  localparam int signed CANCEL_SHIFT_OFFSET = CPL_W + XBAR_FRAC - S_FRAC;

  // Slot of pair (k, j), k < j, in its word's list: word x 64 + index
  function automatic int unsigned pair_slot(input int unsigned k, input int unsigned j);
    int unsigned half;
    int unsigned split;
    int unsigned index;
    half  = NUM_STREAMS / 2;
    split = (NUM_STREAMS + 3) / 4;
    index = 0;
    for (int unsigned a = 0; a < half; a++) begin
      for (int unsigned b = a + 1; b < half; b++) begin
        if (a == k && b == j) return index;
        index++;
      end
    end
    for (int unsigned a = 0; a < split; a++) begin
      for (int unsigned b = half; b < NUM_STREAMS; b++) begin
        if (a == k && b == j) return index;
        index++;
      end
    end
    index = 64;
    for (int unsigned a = half; a < NUM_STREAMS; a++) begin
      for (int unsigned b = a + 1; b < NUM_STREAMS; b++) begin
        if (a == k && b == j) return index;
        index++;
      end
    end
    for (int unsigned a = split; a < half; a++) begin
      for (int unsigned b = half; b < NUM_STREAMS; b++) begin
        if (a == k && b == j) return index;
        index++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned own_stream(input logic half, input int unsigned lane);
    return half ? LANES + lane : lane;
  endfunction

  function automatic int unsigned other_stream(input logic half, input int unsigned lane,
                                               input int unsigned term);
    return (term < own_stream(half, lane)) ? term : term + 1;
  endfunction

  function automatic int unsigned pair_of(input logic half, input int unsigned lane,
                                          input int unsigned term);
    int unsigned k;
    int unsigned j;
    k = own_stream(half, lane);
    j = other_stream(half, lane, term);
    return (k < j) ? pair_slot(k, j) : pair_slot(j, k);
  endfunction

  function automatic int unsigned slot_word(input logic half, input int unsigned lane,
                                            input int unsigned term);
    return pair_of(half, lane, term) / 64;
  endfunction

  function automatic int unsigned slot_index(input logic half, input int unsigned lane,
                                             input int unsigned term);
    return pair_of(half, lane, term) % 64;
  endfunction

  function automatic logic signed [Z_W-1:0] saturate_z(input logic signed [Z_W+2:0] value);
    if (value > (Z_W + 3)'(2 ** (Z_W - 1) - 1)) return {1'b0, {(Z_W - 1) {1'b1}}};
    if (value < -(Z_W + 3)'(2 ** (Z_W - 1))) return {1'b1, {(Z_W - 1) {1'b0}}};
    return Z_W'(value);
  endfunction

  typedef logic signed [IQ_W-1:0] iq_t;
  typedef logic signed [CPL_W-1:0] cpl_t;

  typedef struct packed {
    logic     half;
    vec_tag_t tag;
  } side_t;

  // VALID AND SIDEBAND PIPELINE
  logic  [LATENCY-1:1] valid_q;
  side_t               side_q  [LATENCY-1:1];
  logic  [LATENCY-1:1] ill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:1], det.valid};
  end

  always_ff @(posedge clk) begin
    side_q[1] <= '{half: det.half, tag: det.tag};
    ill_q     <= {ill_q[LATENCY-2:1], det.state[ILL_BIT]};
  end

  for (genvar stage = 2; stage < LATENCY; stage++) begin : g_side_delay
    always_ff @(posedge clk) side_q[stage] <= side_q[stage-1];
  end

  // SOFT SYMBOLS
  gmd_soft_if #(.NUM_STREAMS(NUM_STREAMS)) symbols ();

  gmd_soft_sym #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_soft_sym (
      .clk(clk),
      .rst_n(rst_n),
      .det(det),
      .symbols(symbols.src)
  );

  // Half 0 reaches the products in the cycle the soft symbols appear and half 1 one cycle later,
  // so half 0 takes them from the port and half 1 from the held copy.
  logic        [NUM_STREAMS-1:0][2*XBAR_W-1:0] xbar_q;
  logic        [NUM_STREAMS-1:0][   VAR_W-1:0] variance_q;
  logic signed [     XBAR_W-1:0]               xbar_re_now [NUM_STREAMS];
  logic signed [     XBAR_W-1:0]               xbar_im_now [NUM_STREAMS];
  logic        [      VAR_W-1:0]               variance_now[NUM_STREAMS];

  always_ff @(posedge clk) begin
    if (symbols.valid) begin
      xbar_q     <= symbols.xbar;
      variance_q <= symbols.variance;
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_STREAMS; j++) begin
      xbar_re_now[j] = symbols.valid ? symbols.xbar[j][XBAR_W-1:0] : xbar_q[j][XBAR_W-1:0];
      xbar_im_now[j]  = symbols.valid ? symbols.xbar[j][2*XBAR_W-1:XBAR_W] : xbar_q[j][2*XBAR_W-1:XBAR_W];
      variance_now[j] = symbols.valid ? symbols.variance[j] : variance_q[j];
    end
  end

  // INPUT STAGE
  iq_t                        in_y_re [NUM_RX];
  iq_t                        in_y_im [NUM_RX];
  logic signed [G_MANT_W-1:0] in_g_re [ LANES] [NUM_RX];
  logic signed [G_MANT_W-1:0] in_g_im [ LANES] [NUM_RX];
  logic        [ G_EXP_W-1:0] g_exp_q [ LANES];
  ufloat_t     [   LANES-1:0] bias_q;
  ufloat_t     [   LANES-1:0] noise_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_RX; j++) begin
      in_y_re[j] <= det.y[j][IQ_W-1:0];
      in_y_im[j] <= det.y[j][CPLX_W-1:IQ_W];
    end
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < NUM_RX; j++) begin
        in_g_re[l][j] <= det.state[l*BLOCK_W+2*j*G_MANT_W+:G_MANT_W];
        in_g_im[l][j] <= det.state[l*BLOCK_W+(2*j+1)*G_MANT_W+:G_MANT_W];
      end
      g_exp_q[l] <= det.state[l*BLOCK_W+G_EXP_LSB+:G_EXP_W];
      bias_q[l]  <= det.state[l*BLOCK_W+BIAS_LSB+:UFLOAT_W];
      noise_q[l] <= det.state[l*BLOCK_W+NOISE_LSB+:UFLOAT_W];
    end
  end

  // LANES WITHOUT GAIN
  logic [LANES-1:0] row_zero;  // every G mantissa of the lane zero

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      row_zero[l] = 1'b1;
      for (int j = 0; j < NUM_RX; j++) begin
        if (in_g_re[l][j] != '0 || in_g_im[l][j] != '0) row_zero[l] = 1'b0;
      end
    end
  end

  // G Y PRODUCTS
  logic signed [G_PROD_W-1:0] gy_rr[LANES][NUM_RX];
  logic signed [G_PROD_W-1:0] gy_ii[LANES][NUM_RX];
  logic signed [G_PROD_W-1:0] gy_ri[LANES][NUM_RX];
  logic signed [G_PROD_W-1:0] gy_ir[LANES][NUM_RX];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < NUM_RX; j++) begin
        gy_rr[l][j] <= in_g_re[l][j] * in_y_re[j];
        gy_ii[l][j] <= in_g_im[l][j] * in_y_im[j];
        gy_ri[l][j] <= in_g_re[l][j] * in_y_im[j];
        gy_ir[l][j] <= in_g_im[l][j] * in_y_re[j];
      end
    end
  end

  // G Y SUM
  // Missing antennas are zero terms, so the tree and the latency are the same in every build.
  logic signed [G_TERM_W-1:0] gy_term_re[LANES] [  MAX_RX];
  logic signed [G_TERM_W-1:0] gy_term_im[LANES] [  MAX_RX];
  logic signed [ G_SUM_W-1:0] gy_quad_re[LANES] [MAX_RX/2];
  logic signed [ G_SUM_W-1:0] gy_quad_im[LANES] [MAX_RX/2];
  logic signed [ G_SUM_W-1:0] gy_pair_re[LANES] [MAX_RX/4];
  logic signed [ G_SUM_W-1:0] gy_pair_im[LANES] [MAX_RX/4];
  logic signed [ G_SUM_W-1:0] gy_sum_re [LANES];
  logic signed [ G_SUM_W-1:0] gy_sum_im [LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < MAX_RX; j++) begin
        if (j < NUM_RX) begin
          gy_term_re[l][j] <= G_TERM_W'(gy_rr[l][j]) - G_TERM_W'(gy_ii[l][j]);
          gy_term_im[l][j] <= G_TERM_W'(gy_ri[l][j]) + G_TERM_W'(gy_ir[l][j]);
        end else begin
          gy_term_re[l][j] <= '0;
          gy_term_im[l][j] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < MAX_RX / 2; q++) begin
        gy_quad_re[l][q] <= G_SUM_W'(gy_term_re[l][2*q]) + G_SUM_W'(gy_term_re[l][2*q+1]);
        gy_quad_im[l][q] <= G_SUM_W'(gy_term_im[l][2*q]) + G_SUM_W'(gy_term_im[l][2*q+1]);
      end
      for (int q = 0; q < MAX_RX / 4; q++) begin
        gy_pair_re[l][q] <= gy_quad_re[l][2*q] + gy_quad_re[l][2*q+1];
        gy_pair_im[l][q] <= gy_quad_im[l][2*q] + gy_quad_im[l][2*q+1];
      end
      gy_sum_re[l] <= gy_pair_re[l][0] + gy_pair_re[l][1];
      gy_sum_im[l] <= gy_pair_im[l][0] + gy_pair_im[l][1];
    end
  end

  // ROW EXPONENT
  logic        [G_EXP_W-1:0] g_exp_sum[LANES];
  logic signed [    S_W-1:0] s_re     [LANES];
  logic signed [    S_W-1:0] s_im     [LANES];
  logic signed [SHIFT_W-1:0] g_shift  [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_s
    gmd_ldl_delay #(
        .W    (G_EXP_W),
        .DEPTH(ST_SUM - 1)
    ) u_g_exp_delay (
        .clk     (clk),
        .in_data (g_exp_q[l]),
        .out_data(g_exp_sum[l])
    );

    assign g_shift[l] = SHIFT_W'($signed(g_exp_sum[l])) + SHIFT_W'(G_SHIFT_OFFSET);

    gmd_lindet_round #(
        .IN_W   (G_SUM_W),
        .OUT_W  (S_W),
        .SHIFT_W(SHIFT_W)
    ) u_s_re (
        .clk      (clk),
        .in_value (gy_sum_re[l]),
        .in_shift (g_shift[l]),
        .out_value(s_re[l])
    );

    gmd_lindet_round #(
        .IN_W   (G_SUM_W),
        .OUT_W  (S_W),
        .SHIFT_W(SHIFT_W)
    ) u_s_im (
        .clk      (clk),
        .in_value (gy_sum_im[l]),
        .in_shift (g_shift[l]),
        .out_value(s_im[l])
    );
  end

  // COUPLING BLOCK OF EACH WORD
  logic [CPL_SH_W-1:0] word_sh;
  logic [CPL_SH_W-1:0] word_sh_mag;
  logic [WORD_PAIRS-1:0][CPL_PAIR_W-1:0] word_pairs;
  logic [WORD_PAIRS-1:0][CPL_PAIR_W-1:0] word_pairs_sq;

  always_ff @(posedge clk) begin
    word_sh    <= det.state[CPL_LSB+:CPL_SH_W];
    word_pairs <= det.state[CPL_LSB+CPL_SH_W+:WORD_PAIRS*CPL_PAIR_W];
  end

  gmd_ldl_delay #(
      .W    (CPL_SH_W + WORD_PAIRS * CPL_PAIR_W),
      .DEPTH(ST_WORD_MAG - 3)
  ) u_pair_delay (
      .clk     (clk),
      .in_data ({word_sh, word_pairs}),
      .out_data({word_sh_mag, word_pairs_sq})
  );

  // Squares and magnitudes of the word's pairs, stages ST_WORD_MAG - 1 and ST_WORD_MAG
  logic signed [   2*CPL_W-1:0] square_re[WORD_PAIRS];
  logic signed [   2*CPL_W-1:0] square_im[WORD_PAIRS];
  logic        [CPL_PAIR_W-1:0] sq_pairs [WORD_PAIRS];
  logic        [  CPL_SH_W-1:0] sq_sh;
  logic        [CPL_PAIR_W-1:0] mag_pairs[WORD_PAIRS];
  logic        [  CPL_SH_W-1:0] mag_sh;
  logic        [     MAG_W-1:0] magnitude[WORD_PAIRS];

  always_ff @(posedge clk) begin
    sq_sh <= word_sh_mag;
    for (int n = 0; n < WORD_PAIRS; n++) begin
      square_re[n] <= cpl_t'(word_pairs_sq[n][CPL_W-1:0]) * cpl_t'(word_pairs_sq[n][CPL_W-1:0]);
      square_im[n] <= cpl_t'(word_pairs_sq[n][CPL_PAIR_W-1:CPL_W])
                    * cpl_t'(word_pairs_sq[n][CPL_PAIR_W-1:CPL_W]);
      sq_pairs[n] <= word_pairs_sq[n];
    end
  end

  always_ff @(posedge clk) begin
    mag_sh <= sq_sh;
    for (int n = 0; n < WORD_PAIRS; n++) begin
      magnitude[n] <= MAG_W'(square_re[n][SQ_W-1:0]) + MAG_W'(square_im[n][SQ_W-1:0]);
      mag_pairs[n] <= sq_pairs[n];
    end
  end

  // VECTOR COUPLING TERMS
  // Word 0's terms are held for one cycle so that both words are seen together. The vector
  // register then lasts the two cycles in which its halves select from it.
  logic [CPL_PAIR_W-1:0] hold_pairs[WORD_PAIRS];
  logic [     MAG_W-1:0] hold_mag  [WORD_PAIRS];
  logic [  CPL_SH_W-1:0] hold_sh;
  logic [CPL_PAIR_W-1:0] vec_pairs [         2] [WORD_PAIRS];
  logic [     MAG_W-1:0] vec_mag   [         2] [WORD_PAIRS];
  logic [  CPL_SH_W-1:0] vec_sh;

  always_ff @(posedge clk) begin
    if (valid_q[ST_WORD_MAG] && !side_q[ST_WORD_MAG].half) begin
      hold_pairs <= mag_pairs;
      hold_mag   <= magnitude;
      hold_sh    <= mag_sh;
    end
    if (valid_q[ST_WORD_MAG] && side_q[ST_WORD_MAG].half) begin
      vec_pairs[0] <= hold_pairs;
      vec_mag[0]   <= hold_mag;
      vec_pairs[1] <= mag_pairs;
      vec_mag[1]   <= magnitude;
      vec_sh       <= hold_sh;
    end
  end

  // LANE SELECTION
  // Term i of stream k couples it to stream j = i for i < k and j = i + 1 otherwise.
  logic [CPL_PAIR_W-1:0] sel_pair [LANES][TERMS];
  logic [     MAG_W-1:0] sel_mag  [LANES][TERMS];
  logic [  CPL_SH_W-1:0] sel_sh;
  logic                  sel_half;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < TERMS; i++) begin
        if (i >= OTHERS) begin
          sel_pair[l][i] <= '0;
          sel_mag[l][i]  <= '0;
        end else if (side_q[ST_SELECT-1].half) begin
          sel_pair[l][i] <= vec_pairs[slot_word(1'b1, l, i)][slot_index(1'b1, l, i)];
          sel_mag[l][i]  <= vec_mag[slot_word(1'b1, l, i)][slot_index(1'b1, l, i)];
        end else begin
          sel_pair[l][i] <= vec_pairs[slot_word(1'b0, l, i)][slot_index(1'b0, l, i)];
          sel_mag[l][i]  <= vec_mag[slot_word(1'b0, l, i)][slot_index(1'b0, l, i)];
        end
      end
    end
    sel_sh   <= vec_sh;
    sel_half <= side_q[ST_SELECT-1].half;
  end

  // SOFT SYMBOLS OF EACH TERM
  logic signed [XBAR_W-1:0] term_xbar_re[LANES]                               [TERMS];
  logic signed [XBAR_W-1:0] term_xbar_im[LANES]                               [TERMS];
  logic        [ VAR_W-1:0] term_var    [LANES]                               [TERMS];
  logic        [ TERMS-1:0] term_conj   [LANES];  // the term takes conj(c_jk)

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < TERMS; i++) begin
        term_xbar_re[l][i] = '0;
        term_xbar_im[l][i] = '0;
        term_var[l][i]     = '0;
        term_conj[l][i]    = 1'b0;
        if (i < OTHERS && sel_half) begin
          term_xbar_re[l][i] = xbar_re_now[other_stream(1'b1, l, i)];
          term_xbar_im[l][i] = xbar_im_now[other_stream(1'b1, l, i)];
          term_var[l][i]     = variance_now[other_stream(1'b1, l, i)];
          term_conj[l][i]    = other_stream(1'b1, l, i) < own_stream(1'b1, l);
        end else if (i < OTHERS) begin
          term_xbar_re[l][i] = xbar_re_now[other_stream(1'b0, l, i)];
          term_xbar_im[l][i] = xbar_im_now[other_stream(1'b0, l, i)];
          term_var[l][i]     = variance_now[other_stream(1'b0, l, i)];
          term_conj[l][i]    = other_stream(1'b0, l, i) < own_stream(1'b0, l);
        end
      end
    end
  end

  // CANCELLATION AND VARIANCE PRODUCTS
  logic signed [C_PROD_W-1:0] cx_rr   [LANES] [TERMS];
  logic signed [C_PROD_W-1:0] cx_ii   [LANES] [TERMS];
  logic signed [C_PROD_W-1:0] cx_ri   [LANES] [TERMS];
  logic signed [C_PROD_W-1:0] cx_ir   [LANES] [TERMS];
  logic        [T_PROD_W-1:0] cv_prod [LANES] [TERMS];
  logic        [   TERMS-1:0] conj_q  [LANES];
  logic        [CPL_SH_W-1:0] prod_sh;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < TERMS; i++) begin
        cx_rr[l][i]   <= cpl_t'(sel_pair[l][i][CPL_W-1:0]) * term_xbar_re[l][i];
        cx_ii[l][i]   <= cpl_t'(sel_pair[l][i][CPL_PAIR_W-1:CPL_W]) * term_xbar_im[l][i];
        cx_ri[l][i]   <= cpl_t'(sel_pair[l][i][CPL_W-1:0]) * term_xbar_im[l][i];
        cx_ir[l][i]   <= cpl_t'(sel_pair[l][i][CPL_PAIR_W-1:CPL_W]) * term_xbar_re[l][i];
        cv_prod[l][i] <= sel_mag[l][i] * term_var[l][i];
      end
      conj_q[l] <= term_conj[l];
    end
    prod_sh <= sel_sh;
  end

  // CANCELLATION SUM
  logic signed [C_TERM_W-1:0] cx_term_re[LANES] [  TERMS];
  logic signed [C_TERM_W-1:0] cx_term_im[LANES] [  TERMS];
  logic signed [ C_SUM_W-1:0] cx_quad_re[LANES] [TERMS/2];
  logic signed [ C_SUM_W-1:0] cx_quad_im[LANES] [TERMS/2];
  logic signed [ C_SUM_W-1:0] cx_pair_re[LANES] [TERMS/4];
  logic signed [ C_SUM_W-1:0] cx_pair_im[LANES] [TERMS/4];
  logic signed [ C_SUM_W-1:0] c_re      [LANES];
  logic signed [ C_SUM_W-1:0] c_im      [LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < TERMS; i++) begin
        if (conj_q[l][i]) begin
          cx_term_re[l][i] <= C_TERM_W'(cx_rr[l][i]) + C_TERM_W'(cx_ii[l][i]);
          cx_term_im[l][i] <= C_TERM_W'(cx_ri[l][i]) - C_TERM_W'(cx_ir[l][i]);
        end else begin
          cx_term_re[l][i] <= C_TERM_W'(cx_rr[l][i]) - C_TERM_W'(cx_ii[l][i]);
          cx_term_im[l][i] <= C_TERM_W'(cx_ri[l][i]) + C_TERM_W'(cx_ir[l][i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < TERMS / 2; q++) begin
        cx_quad_re[l][q] <= C_SUM_W'(cx_term_re[l][2*q]) + C_SUM_W'(cx_term_re[l][2*q+1]);
        cx_quad_im[l][q] <= C_SUM_W'(cx_term_im[l][2*q]) + C_SUM_W'(cx_term_im[l][2*q+1]);
      end
      for (int q = 0; q < TERMS / 4; q++) begin
        cx_pair_re[l][q] <= cx_quad_re[l][2*q] + cx_quad_re[l][2*q+1];
        cx_pair_im[l][q] <= cx_quad_im[l][2*q] + cx_quad_im[l][2*q+1];
      end
      c_re[l] <= cx_pair_re[l][0] + cx_pair_re[l][1];
      c_im[l] <= cx_pair_im[l][0] + cx_pair_im[l][1];
    end
  end

  // Shift of the vector, delayed to stages ST_C - 1 and ST_C
  logic [CPL_SH_W-1:0] sh_t;
  logic [CPL_SH_W-1:0] sh_c;

  gmd_ldl_delay #(
      .W    (CPL_SH_W),
      .DEPTH(ST_C - 1 - ST_PROD)
  ) u_sh_delay (
      .clk     (clk),
      .in_data (prod_sh),
      .out_data(sh_t)
  );

  always_ff @(posedge clk) sh_c <= sh_t;

  // BIAS FOR THE LATER STAGES
  ufloat_t [LANES-1:0] bias_c;
  ufloat_t [LANES-1:0] bias_v;
  ufloat_t [LANES-1:0] bias_z;
  ufloat_t [LANES-1:0] bias_p;
  logic    [LANES-1:0] row_zero_c;
  logic    [LANES-1:0] row_zero_v;
  logic    [LANES-1:0] row_zero_z;
  logic    [LANES-1:0] row_zero_p;
  logic    [FEXP_W-1:0] bias_exp_c[LANES];

  gmd_ldl_delay #(
      .W    (LANES * (UFLOAT_W + 1)),
      .DEPTH(ST_C - 1)
  ) u_bias_delay (
      .clk     (clk),
      .in_data ({row_zero, bias_q}),
      .out_data({row_zero_c, bias_c})
  );

  gmd_ldl_delay #(
      .W    (LANES * (UFLOAT_W + 1)),
      .DEPTH(ST_R - ST_C)
  ) u_bias_delay_tail (
      .clk     (clk),
      .in_data ({row_zero_c, bias_c}),
      .out_data({row_zero_v, bias_v})
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) bias_exp_c[l] = bias_c[l].exp;
  end

  always_ff @(posedge clk) begin
    bias_z     <= bias_v;
    bias_p     <= bias_z;
    row_zero_z <= row_zero_v;
    row_zero_p <= row_zero_z;
  end

  // RESIDUAL VARIANCE AND SINR
  ufloat_t [LANES-1:0] est_sinr;

  gmd_lindet_sinr #(
      .NUM_STREAMS(NUM_STREAMS),
      .PROD_W     (T_PROD_W),
      .NOISE_LEAD (ST_PROD - 1),
      .LATENCY    (LATENCY - ST_PROD)
  ) u_sinr (
      .clk         (clk),
      .in_var_prod (cv_prod),
      .in_noise    (noise_q),
      .in_sh       (sh_t),
      .in_bias_exp (bias_exp_c),
      .in_bias     (bias_v),
      .in_bias_late(bias_p),
      .in_row_zero (row_zero_p),
      .out_sinr    (est_sinr)
  );

  // ESTIMATE
  logic signed [S_W-1:0] s_re_z[LANES];
  logic signed [S_W-1:0] s_im_z[LANES];
  logic signed [R_W-1:0] r_re[LANES];
  logic signed [R_W-1:0] r_im[LANES];
  logic signed [Z_W-1:0] z_re[LANES];
  logic signed [Z_W-1:0] z_im[LANES];
  logic signed [BIAS_PROD_W-1:0] p_re[LANES];
  logic signed [BIAS_PROD_W-1:0] p_im[LANES];
  logic signed [EST_W-1:0] x_re[LANES];
  logic signed [EST_W-1:0] x_im[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_x
    logic signed [SHIFT_W-1:0] r_shift;
    logic signed [SHIFT_W-1:0] bias_shift;
    logic signed [    Z_W+2:0] z_wide_re;
    logic signed [    Z_W+2:0] z_wide_im;

    gmd_ldl_delay #(
        .W    (2 * S_W),
        .DEPTH(ST_R - ST_S)
    ) u_s_delay (
        .clk     (clk),
        .in_data ({s_im[l], s_re[l]}),
        .out_data({s_im_z[l], s_re_z[l]})
    );

    assign r_shift = -(SHIFT_W'(CANCEL_SHIFT_OFFSET) + SHIFT_W'(sh_c));

    gmd_lindet_round #(
        .IN_W   (C_SUM_W),
        .OUT_W  (R_W),
        .SHIFT_W(SHIFT_W)
    ) u_r_re (
        .clk      (clk),
        .in_value (c_re[l]),
        .in_shift (r_shift),
        .out_value(r_re[l])
    );

    gmd_lindet_round #(
        .IN_W   (C_SUM_W),
        .OUT_W  (R_W),
        .SHIFT_W(SHIFT_W)
    ) u_r_im (
        .clk      (clk),
        .in_value (c_im[l]),
        .in_shift (r_shift),
        .out_value(r_im[l])
    );

    assign z_wide_re = (Z_W + 3)'(s_re_z[l]) + (Z_W + 3)'(r_re[l]);
    assign z_wide_im = (Z_W + 3)'(s_im_z[l]) + (Z_W + 3)'(r_im[l]);

    always_ff @(posedge clk) begin
      z_re[l] <= saturate_z(z_wide_re);
      z_im[l] <= saturate_z(z_wide_im);
    end

    always_ff @(posedge clk) begin
      p_re[l] <= z_re[l] * $signed({1'b0, bias_z[l].mant});
      p_im[l] <= z_im[l] * $signed({1'b0, bias_z[l].mant});
    end

    assign bias_shift = SHIFT_W'($signed(bias_p[l].exp)) + SHIFT_W'(BIAS_SHIFT_OFFSET);

    gmd_lindet_round #(
        .IN_W   (BIAS_PROD_W),
        .OUT_W  (EST_W),
        .SHIFT_W(SHIFT_W)
    ) u_x_re (
        .clk      (clk),
        .in_value (p_re[l]),
        .in_shift (bias_shift),
        .out_value(x_re[l])
    );

    gmd_lindet_round #(
        .IN_W   (BIAS_PROD_W),
        .OUT_W  (EST_W),
        .SHIFT_W(SHIFT_W)
    ) u_x_im (
        .clk      (clk),
        .in_value (p_im[l]),
        .in_shift (bias_shift),
        .out_value(x_im[l])
    );
  end

  // OUTPUT ALIGNMENT
  logic [LANES-1:0][2*EST_W-1:0] x_packed;
  logic [LANES-1:0][2*EST_W-1:0] x_out;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_pack
    assign x_packed[l] = {x_im[l], x_re[l]};
  end

  gmd_ldl_delay #(
      .W    (LANES * 2 * EST_W),
      .DEPTH(LATENCY - 1 - ST_X)
  ) u_x_delay (
      .clk     (clk),
      .in_data (x_packed),
      .out_data(x_out)
  );

  // Observation point for the accuracy tests
  logic     [LANES-1:0][2*EST_W-1:0] est_q;
  logic                              est_valid_q;
  logic                              est_half_q;
  vec_tag_t                          est_tag_q;
  logic                              est_ill_q;

  // OUTPUT STAGE
  // Word 0 has no ill bit, so a half 0 result takes it from the word 1 entry one stage behind.
  always_ff @(posedge clk) begin
    if (!rst_n) est_valid_q <= 1'b0;
    else est_valid_q <= valid_q[LATENCY-1];
  end

  always_ff @(posedge clk) begin
    est_q      <= x_out;
    est_half_q <= side_q[LATENCY-1].half;
    est_tag_q  <= side_q[LATENCY-1].tag;
    est_ill_q  <= side_q[LATENCY-1].half ? ill_q[LATENCY-1] : ill_q[LATENCY-2];
  end

  assign est.valid = est_valid_q;
  assign est.half  = est_half_q;
  assign est.est   = est_q;
  assign est.sinr  = est_sinr;
  assign est.ill   = est_ill_q;
  assign est.tag   = est_tag_q;

endmodule
