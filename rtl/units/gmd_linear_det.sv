// Unbiased MMSE estimates x = beta G y, one vector half per cycle.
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

  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned BLOCK_W = 32 * NUM_RX + 50;
  localparam int unsigned G_EXP_LSB = 32 * NUM_RX;
  localparam int unsigned BIAS_LSB = G_EXP_LSB + G_EXP_W;
  localparam int unsigned SINR_LSB = BIAS_LSB + UFLOAT_W;
  localparam int unsigned ILL_BIT = LANES * BLOCK_W + 3 * NUM_STREAMS;
  localparam int unsigned LATENCY = 9;

  localparam int unsigned PROD_W = 2 * IQ_W;  // one real product
  localparam int unsigned TERM_W = PROD_W + 1;  // one complex product component
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned SUM_W = PAIR_W + 2;
  localparam int unsigned S_W = 24;  // biased estimate, Q5.19
  localparam int unsigned S_FRAC = 19;
  localparam int unsigned BIAS_PROD_W = S_W + FMANT_W;
  localparam int unsigned SHIFT_W = 8;

  localparam int unsigned IQ_FRAC = IQ_W - 1;

  // MMSE passes with priors are refused at the push, so the priors are not read yet.
  // verilator lint_off UNUSEDSIGNAL
  prior_rec_t unused_prior;
  assign unused_prior = det.prior;
  // verilator lint_on UNUSEDSIGNAL

  // Scale from the integer products to the Q5.19 and Q4.14 grids
  localparam int signed G_SHIFT_OFFSET = S_FRAC - 2 * IQ_FRAC;
  localparam int signed BIAS_SHIFT_OFFSET = EST_FRAC - S_FRAC - (FMANT_W - 1);

  typedef logic signed [IQ_W-1:0] iq_t;

  typedef struct packed {
    logic                          half;
    vec_tag_t                      tag;
    logic [LANES-1:0][G_EXP_W-1:0] g_exp;
    ufloat_t [LANES-1:0]           bias;
    ufloat_t [LANES-1:0]           sinr;
  } side_t;

  logic        [    LATENCY-1:1]              valid_q;
  side_t                                      side_q      [LATENCY-1:1];
  logic        [    LATENCY-1:1]              ill_q;

  iq_t                                        in_y_re     [     NUM_RX];
  iq_t                                        in_y_im     [     NUM_RX];
  iq_t                                        in_g_re     [      LANES] [  NUM_RX];
  iq_t                                        in_g_im     [      LANES] [  NUM_RX];

  logic signed [     PROD_W-1:0]              prod_rr     [      LANES] [  NUM_RX];
  logic signed [     PROD_W-1:0]              prod_ii     [      LANES] [  NUM_RX];
  logic signed [     PROD_W-1:0]              prod_ri     [      LANES] [  NUM_RX];
  logic signed [     PROD_W-1:0]              prod_ir     [      LANES] [  NUM_RX];

  logic signed [     TERM_W-1:0]              term_re     [      LANES] [  MAX_RX];
  logic signed [     TERM_W-1:0]              term_im     [      LANES] [  MAX_RX];
  logic signed [     PAIR_W-1:0]              pair_re     [      LANES] [MAX_RX/2];
  logic signed [     PAIR_W-1:0]              pair_im     [      LANES] [MAX_RX/2];
  logic signed [      SUM_W-1:0]              sum_re      [      LANES];
  logic signed [      SUM_W-1:0]              sum_im      [      LANES];

  logic signed [    SHIFT_W-1:0]              g_shift     [      LANES];
  logic signed [        S_W-1:0]              s_re        [      LANES];
  logic signed [        S_W-1:0]              s_im        [      LANES];
  logic signed [BIAS_PROD_W-1:0]              biased_re   [      LANES];
  logic signed [BIAS_PROD_W-1:0]              biased_im   [      LANES];
  logic signed [    SHIFT_W-1:0]              bias_shift  [      LANES];
  logic signed [      EST_W-1:0]              x_re        [      LANES];
  logic signed [      EST_W-1:0]              x_im        [      LANES];

  // Observation point for the accuracy tests
  logic        [      LANES-1:0][2*EST_W-1:0] est_q;
  logic                                       est_valid_q;
  logic                                       est_half_q;
  vec_tag_t                                   est_tag_q;
  ufloat_t     [      LANES-1:0]              est_sinr_q;
  logic                                       est_ill_q;

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      est_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[LATENCY-2:1], det.valid};
      est_valid_q <= valid_q[LATENCY-1];
    end
  end

  // INPUT STAGE
  always_ff @(posedge clk) begin
    side_q[1].half <= det.half;
    side_q[1].tag  <= det.tag;
    for (int j = 0; j < NUM_RX; j++) begin
      in_y_re[j] <= det.y[j][IQ_W-1:0];
      in_y_im[j] <= det.y[j][CPLX_W-1:IQ_W];
    end
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < NUM_RX; j++) begin
        in_g_re[l][j] <= det.state[l*BLOCK_W+j*CPLX_W+:IQ_W];
        in_g_im[l][j] <= det.state[l*BLOCK_W+j*CPLX_W+IQ_W+:IQ_W];
      end
      side_q[1].g_exp[l] <= det.state[l*BLOCK_W+G_EXP_LSB+:G_EXP_W];
      side_q[1].bias[l]  <= det.state[l*BLOCK_W+BIAS_LSB+:UFLOAT_W];
      side_q[1].sinr[l]  <= det.state[l*BLOCK_W+SINR_LSB+:UFLOAT_W];
    end
  end

  // SIDEBAND DELAY
  always_ff @(posedge clk) begin
    ill_q <= {ill_q[LATENCY-2:1], det.state[ILL_BIT]};
  end

  for (genvar stage = 2; stage < LATENCY; stage++) begin : g_side_delay
    always_ff @(posedge clk) side_q[stage] <= side_q[stage-1];
  end

  // REAL PRODUCTS
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < NUM_RX; j++) begin
        prod_rr[l][j] <= in_g_re[l][j] * in_y_re[j];
        prod_ii[l][j] <= in_g_im[l][j] * in_y_im[j];
        prod_ri[l][j] <= in_g_re[l][j] * in_y_im[j];
        prod_ir[l][j] <= in_g_im[l][j] * in_y_re[j];
      end
    end
  end

  // COMPLEX PRODUCTS AND FIRST SUM LEVEL
  // The sum is always eight terms wide with zeros for missing antennas, so that the
  // latency is the same in every build.
  for (genvar l = 0; l < LANES; l++) begin : g_lane_terms
    for (genvar j = 0; j < MAX_RX; j++) begin : g_term
      if (j < NUM_RX) begin : g_used
        assign term_re[l][j] = TERM_W'(prod_rr[l][j]) - TERM_W'(prod_ii[l][j]);
        assign term_im[l][j] = TERM_W'(prod_ri[l][j]) + TERM_W'(prod_ir[l][j]);
      end else begin : g_pad
        assign term_re[l][j] = '0;
        assign term_im[l][j] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < MAX_RX / 2; q++) begin
        pair_re[l][q] <= PAIR_W'(term_re[l][2*q]) + PAIR_W'(term_re[l][2*q+1]);
        pair_im[l][q] <= PAIR_W'(term_im[l][2*q]) + PAIR_W'(term_im[l][2*q+1]);
      end
    end
  end

  // LAST SUM LEVELS
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      sum_re[l] <= (SUM_W'(pair_re[l][0]) + SUM_W'(pair_re[l][1]))
                 + (SUM_W'(pair_re[l][2]) + SUM_W'(pair_re[l][3]));
      sum_im[l] <= (SUM_W'(pair_im[l][0]) + SUM_W'(pair_im[l][1]))
                 + (SUM_W'(pair_im[l][2]) + SUM_W'(pair_im[l][3]));
    end
  end

  // ROW EXPONENT AND BIAS
  for (genvar l = 0; l < LANES; l++) begin : g_lane_scale
    assign g_shift[l] = SHIFT_W'($signed(side_q[4].g_exp[l])) + SHIFT_W'(G_SHIFT_OFFSET);

    gmd_lindet_round #(
        .IN_W   (SUM_W),
        .OUT_W  (S_W),
        .SHIFT_W(SHIFT_W)
    ) u_s_re (
        .clk      (clk),
        .in_value (sum_re[l]),
        .in_shift (g_shift[l]),
        .out_value(s_re[l])
    );

    gmd_lindet_round #(
        .IN_W   (SUM_W),
        .OUT_W  (S_W),
        .SHIFT_W(SHIFT_W)
    ) u_s_im (
        .clk      (clk),
        .in_value (sum_im[l]),
        .in_shift (g_shift[l]),
        .out_value(s_im[l])
    );

    always_ff @(posedge clk) begin
      biased_re[l] <= s_re[l] * $signed({1'b0, side_q[6].bias[l].mant});
      biased_im[l] <= s_im[l] * $signed({1'b0, side_q[6].bias[l].mant});
    end

    assign bias_shift[l] = SHIFT_W'($signed(side_q[7].bias[l].exp)) + SHIFT_W'(BIAS_SHIFT_OFFSET);

    gmd_lindet_round #(
        .IN_W   (BIAS_PROD_W),
        .OUT_W  (EST_W),
        .SHIFT_W(SHIFT_W)
    ) u_x_re (
        .clk      (clk),
        .in_value (biased_re[l]),
        .in_shift (bias_shift[l]),
        .out_value(x_re[l])
    );

    gmd_lindet_round #(
        .IN_W   (BIAS_PROD_W),
        .OUT_W  (EST_W),
        .SHIFT_W(SHIFT_W)
    ) u_x_im (
        .clk      (clk),
        .in_value (biased_im[l]),
        .in_shift (bias_shift[l]),
        .out_value(x_im[l])
    );

    assign est_q[l] = {x_im[l], x_re[l]};
  end

  // OUTPUT STAGE
  // Word 0 has no ill bit, so a half 0 result takes it from the word 1 entry one stage behind.
  always_ff @(posedge clk) begin
    est_half_q <= side_q[LATENCY-1].half;
    est_tag_q  <= side_q[LATENCY-1].tag;
    est_sinr_q <= side_q[LATENCY-1].sinr;
    est_ill_q  <= side_q[LATENCY-1].half ? ill_q[LATENCY-1] : ill_q[LATENCY-2];
  end

  assign est.valid = est_valid_q;
  assign est.half  = est_half_q;
  assign est.est   = est_q;
  assign est.sinr  = est_sinr_q;
  assign est.ill   = est_ill_q;
  assign est.tag   = est_tag_q;

endmodule
