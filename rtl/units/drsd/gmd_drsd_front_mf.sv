// DRSD matched filter b = H_n^H y_n, one stream per cycle over the vector period.
module gmd_drsd_front_mf
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               in_start,        // word 0 on the bus
    input  logic                                               in_second,       // word 1 on the bus
    input  logic     [LAYERS-1:0][NUM_RX-1:0][     CPLX_W-1:0] in_rows,         // with in_start
    input  logic     [LAYERS-1:0][HW_EXP_W-1:0]                in_hw_exp,       // with in_start
    input  logic     [NUM_RX-1:0][  CPLX_W-1:0]                in_y,            // with in_start
    input  logic     [   EXP_W-1:0]                            in_e,            // with in_second
    input  logic     [STREAM_CNT_W-1:0]                        in_num_streams,  // with in_second
    output logic                                               out_valid,
    output logic     [LAYER_IDX_W-1:0]                         out_stream,
    output sub_cplx_t                                          out_b
);

  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned QUAD_W = PAIR_W + 1;
  localparam int unsigned SUM_W = QUAD_W + 1;
  localparam int unsigned SHIFT_W = 8;
  localparam int signed B_SHIFT_OFFSET = SUB_FRAC - 2 * (IQ_W - 1);
  localparam int unsigned RESULT_STAGE = 7;  // op, products, pairs, quads, sum, guard, out

  typedef logic signed [IQ_W-1:0] iq_t;

  typedef struct packed {
    logic [LAYER_IDX_W-1:0]    stream;
    logic                      used;
    logic signed [SHIFT_W-1:0] shift;
  } side_t;

  logic        [     LAYERS-1:0][NUM_RX-1:0][CPLX_W-1:0] rows_q;
  logic        [     LAYERS-1:0][HW_EXP_W-1:0]           hw_exp_q;
  logic        [     NUM_RX-1:0][  CPLX_W-1:0]           y_q;
  logic        [      EXP_W-1:0]                         e_q;
  logic        [STREAM_CNT_W-1:0]                        num_streams_q;
  logic        [     LAYERS-1:0]                         phase_q;

  logic        [      EXP_W-1:0]                         phase_e;
  logic        [STREAM_CNT_W-1:0]                        phase_num_streams;
  logic        [LAYER_IDX_W-1:0]                         phase_stream;

  logic        [RESULT_STAGE:1]                          valid_q;
  side_t                                                 side_q       [1:RESULT_STAGE];

  iq_t                                                   op_h_re      [     NUM_RX];
  iq_t                                                   op_h_im      [     NUM_RX];
  iq_t                                                   op_y_re      [     NUM_RX];
  iq_t                                                   op_y_im      [     NUM_RX];

  logic signed [     PROD_W-1:0]                         prod_rr      [     NUM_RX];
  logic signed [     PROD_W-1:0]                         prod_ii      [     NUM_RX];
  logic signed [     PROD_W-1:0]                         prod_ri      [     NUM_RX];
  logic signed [     PROD_W-1:0]                         prod_ir      [     NUM_RX];

  logic signed [     TERM_W-1:0]                         term_re      [     MAX_RX];
  logic signed [     TERM_W-1:0]                         term_im      [     MAX_RX];
  logic signed [     PAIR_W-1:0]                         pair_re      [   MAX_RX/2];
  logic signed [     PAIR_W-1:0]                         pair_im      [   MAX_RX/2];
  logic signed [     QUAD_W-1:0]                         quad_re      [   MAX_RX/4];
  logic signed [     QUAD_W-1:0]                         quad_im      [   MAX_RX/4];
  logic signed [      SUM_W-1:0]                         sum_re;
  logic signed [      SUM_W-1:0]                         sum_im;
  sub_comp_t                                             b_re;
  sub_comp_t                                             b_im;

  // VECTOR CAPTURE
  always_ff @(posedge clk) begin
    if (in_start) begin
      rows_q   <= in_rows;
      hw_exp_q <= in_hw_exp;
      y_q      <= in_y;
    end
    if (in_second) begin
      e_q           <= in_e;
      num_streams_q <= in_num_streams;
    end
  end

  // STREAM PHASES
  // Phase 0 coincides with word 1, so its block exponent and stream count come from the bus.
  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= {phase_q[LAYERS-2:0], in_start};
  end

  always_comb begin
    phase_stream = '0;
    for (int k = 0; k < LAYERS; k++) begin
      if (phase_q[k]) phase_stream = LAYER_IDX_W'(k);
    end
    phase_e           = phase_q[0] ? in_e : e_q;
    phase_num_streams = phase_q[0] ? in_num_streams : num_streams_q;
  end

  // OPERAND STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[RESULT_STAGE-1:1], |phase_q};
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_RX; j++) begin
      op_h_re[j] <= rows_q[phase_stream][j][IQ_W-1:0];
      op_h_im[j] <= rows_q[phase_stream][j][CPLX_W-1:IQ_W];
      op_y_re[j] <= y_q[j][IQ_W-1:0];
      op_y_im[j] <= y_q[j][CPLX_W-1:IQ_W];
    end
    side_q[1].stream <= phase_stream;
    side_q[1].used   <= {2'b00, phase_stream} < phase_num_streams;
    side_q[1].shift  <= SHIFT_W'($signed({1'b0, phase_e}))
                      + SHIFT_W'($signed(hw_exp_q[phase_stream])) + SHIFT_W'(B_SHIFT_OFFSET);
  end

  for (genvar stage = 2; stage <= RESULT_STAGE; stage++) begin : g_side_delay
    always_ff @(posedge clk) side_q[stage] <= side_q[stage-1];
  end

  // REAL PRODUCTS
  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_RX; j++) begin
      prod_rr[j] <= op_h_re[j] * op_y_re[j];
      prod_ii[j] <= op_h_im[j] * op_y_im[j];
      prod_ri[j] <= op_h_re[j] * op_y_im[j];
      prod_ir[j] <= op_h_im[j] * op_y_re[j];
    end
  end

  // COMPLEX PRODUCTS AND PAIRS
  // The tree is always eight terms wide, so both builds have the same latency.
  for (genvar j = 0; j < MAX_RX; j++) begin : g_term
    if (j < NUM_RX) begin : g_used
      assign term_re[j] = TERM_W'(prod_rr[j]) - TERM_W'(prod_ii[j]);
      assign term_im[j] = TERM_W'(prod_ri[j]) + TERM_W'(prod_ir[j]);
    end else begin : g_pad
      assign term_re[j] = '0;
      assign term_im[j] = '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < MAX_RX / 2; q++) begin
      pair_re[q] <= PAIR_W'(term_re[2*q]) + PAIR_W'(term_re[2*q+1]);
      pair_im[q] <= PAIR_W'(term_im[2*q]) + PAIR_W'(term_im[2*q+1]);
    end
  end

  // QUADS AND SUM
  always_ff @(posedge clk) begin
    for (int q = 0; q < MAX_RX / 4; q++) begin
      quad_re[q] <= QUAD_W'(pair_re[2*q]) + QUAD_W'(pair_re[2*q+1]);
      quad_im[q] <= QUAD_W'(pair_im[2*q]) + QUAD_W'(pair_im[2*q+1]);
    end
    sum_re <= SUM_W'(quad_re[0]) + SUM_W'(quad_re[1]);
    sum_im <= SUM_W'(quad_im[0]) + SUM_W'(quad_im[1]);
  end

  // SCALE TO THE DETECTION GRID
  gmd_lindet_round #(
      .IN_W   (SUM_W),
      .OUT_W  (SUB_W),
      .SHIFT_W(SHIFT_W)
  ) u_b_re (
      .clk      (clk),
      .in_value (sum_re),
      .in_shift (side_q[5].shift),
      .out_value(b_re)
  );

  gmd_lindet_round #(
      .IN_W   (SUM_W),
      .OUT_W  (SUB_W),
      .SHIFT_W(SHIFT_W)
  ) u_b_im (
      .clk      (clk),
      .in_value (sum_im),
      .in_shift (side_q[5].shift),
      .out_value(b_im)
  );

  // Streams past the packet's count read as zero whatever their rows hold.
  assign out_valid  = valid_q[RESULT_STAGE];
  assign out_stream = side_q[RESULT_STAGE].stream;
  assign out_b.re   = side_q[RESULT_STAGE].used ? b_re : '0;
  assign out_b.im   = side_q[RESULT_STAGE].used ? b_im : '0;

endmodule
