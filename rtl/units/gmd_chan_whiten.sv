// Per-antenna whitening factors of one packet from its noise beat.
module gmd_chan_whiten
  import gmd_pkg::*;
#(
    parameter  int unsigned NUM_RX   = 8,
    localparam int unsigned WHITE_W  = 17,
    localparam int unsigned RX_IDX_W = $clog2(NUM_RX)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 take,      // noise beat taken
    input  logic [      NUM_RX-1:0][NOISE_W-1:0] noise,
    input  logic [STREAM_CNT_W-1:0]              num_rx,
    output logic                                 done,      // one cycle, factors valid from the next
    output logic [      NUM_RX-1:0][WHITE_W-1:0] white,     // U1.16
    output logic [     NOISE_W-1:0]              sigma_min, // smallest floored variance, U0.32
    output logic [      NUM_RX-1:0][NOISE_W-1:0] variance   // floored, 0 at or above num_rx
);

  localparam logic [NOISE_W-1:0] NOISE_FLOOR = NOISE_W'(16);
  localparam logic [WHITE_W-1:0] WHITE_ONE = WHITE_W'(1) << 16;
  localparam int unsigned ROOT_LATENCY = 10;
  localparam int unsigned STEP_W = $clog2(2 * NUM_RX + ROOT_LATENCY + 2) + 1;

  // Schedule, counted from the cycle after the noise beat
  localparam int unsigned ROOTS_DONE = NUM_RX + ROOT_LATENCY;
  localparam int unsigned FACTOR_FIRST = ROOTS_DONE + 1;
  localparam int unsigned LAST_STEP = FACTOR_FIRST + NUM_RX;

  logic                                 busy;
  logic [      STEP_W-1:0]              step;
  logic [      NUM_RX-1:0][NOISE_W-1:0] noise_q;
  logic [STREAM_CNT_W-1:0]              num_rx_q;

  logic                                 issue;
  logic [    RX_IDX_W-1:0]              issue_idx;
  logic [     NOISE_W-1:0]              issue_value;
  logic                                 issue_used;
  logic [    RX_IDX_W-1:0]              min_idx;

  logic                                 root_valid;
  logic [            20:0]              root;
  logic [            19:0]              root_mant;
  logic [             3:0]              root_shift;
  logic [    RX_IDX_W-1:0]              root_idx;
  logic [      NUM_RX-1:0][       20:0] roots;
  logic [      NUM_RX-1:0][       19:0] mants;
  logic [      NUM_RX-1:0][        3:0] shifts;

  logic [            19:0]              sqrt_min;
  logic                                 prod_valid;
  logic [    RX_IDX_W-1:0]              prod_idx;
  logic [            40:0]              prod;
  logic [             3:0]              prod_diff;
  logic [            17:0]              prod_shifted;
  logic [            17:0]              prod_rounded;
  logic [    RX_IDX_W-1:0]              factor_idx;

  // SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else begin
      done <= busy && (step == STEP_W'(LAST_STEP - 1));
      if (take) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= (step != STEP_W'(LAST_STEP));
        step <= step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      noise_q  <= noise;
      num_rx_q <= num_rx;
    end
  end

  // FLOOR AND MINIMUM
  assign issue       = busy && (step < STEP_W'(NUM_RX));
  assign issue_idx   = RX_IDX_W'(step);
  assign issue_used  = (STREAM_CNT_W'(issue_idx) < num_rx_q);
  assign issue_value = (noise_q[issue_idx] < NOISE_FLOOR) ? NOISE_FLOOR : noise_q[issue_idx];

  always_ff @(posedge clk) begin
    if (issue) variance[issue_idx] <= issue_used ? issue_value : '0;
  end

  always_ff @(posedge clk) begin
    if (issue && issue_used && (issue_idx == '0 || issue_value < sigma_min)) begin
      sigma_min <= issue_value;
      min_idx   <= issue_idx;
    end
  end

  // RECIPROCAL SQUARE ROOTS
  gmd_rsqrt #(
      .TAG_W(RX_IDX_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_value (issue_value),
      .in_tag   (issue_idx),
      .out_valid(root_valid),
      .out_root (root),
      .out_mant (root_mant),
      .out_shift(root_shift),
      .out_tag  (root_idx)
  );

  always_ff @(posedge clk) begin
    if (root_valid) begin
      roots[root_idx]  <= root;
      mants[root_idx]  <= root_mant;
      shifts[root_idx] <= root_shift;
    end
  end

  // SQUARE ROOT OF THE MINIMUM
  always_ff @(posedge clk) begin
    if (step == STEP_W'(ROOTS_DONE)) sqrt_min <= 20'((41'(mants[min_idx]) * 41'(roots[min_idx])) >> 20);
  end

  // FACTORS
  assign factor_idx = RX_IDX_W'(step - STEP_W'(FACTOR_FIRST));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= busy && (step >= STEP_W'(FACTOR_FIRST)) && (step < STEP_W'(LAST_STEP));
    end
  end

  always_ff @(posedge clk) begin
    prod_idx  <= factor_idx;
    prod      <= 41'(roots[factor_idx]) * 41'(sqrt_min);
    prod_diff <= shifts[min_idx] - shifts[factor_idx];
  end

  // Shift first and round on the short result, so the add stays narrow.
  assign prod_shifted = 18'(prod >> (6'd23 + 6'(prod_diff)));
  assign prod_rounded = 18'((19'(prod_shifted) + 19'd1) >> 1);

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      if (STREAM_CNT_W'(prod_idx) >= num_rx_q) begin
        white[prod_idx] <= '0;
      end else if (prod_rounded >= 18'(WHITE_ONE)) begin
        white[prod_idx] <= WHITE_ONE;
      end else begin
        white[prod_idx] <= WHITE_W'(prod_rounded);
      end
    end
  end

endmodule
