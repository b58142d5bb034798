// Distance order and squared offsets of the eight 64-QAM levels on one axis.
module gmd_cand_gen_axis
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LEVELS = 8,
    localparam int unsigned MULT_W = COEF_W + 3,  // up to 7 g
    localparam int unsigned OFFSET_W = Z_W + 1,
    localparam int unsigned SQ_W = 2 * OFFSET_W - 2
) (
    input logic clk,
    input z_comp_t in_z,  // from the rotation
    input coef_t in_g,
    input coef_t in_g1,  // g and its multiples, one stage later
    input logic signed [MULT_W-1:0] in_g3,
    input logic signed [MULT_W-1:0] in_g5,
    input logic signed [MULT_W-1:0] in_g7,
    output logic [LEVELS-1:0][2:0] out_order,  // level of each distance rank, three stages later
    output logic [LEVELS-1:0][SQ_W-1:0] out_sq  // by level
);

  localparam int unsigned MIDPOINTS = 2 * LEVELS - 3;  // k = -6 to 6
  localparam int signed MID_LOW = -(LEVELS - 2);
  localparam int unsigned LOW_W = 13;  // low part of an offset, unsigned
  localparam int unsigned HIGH_W = OFFSET_W - LOW_W;  // high part, signed
  localparam int unsigned PART_SQ_W = 2 * LOW_W;
  localparam int unsigned CROSS_W = HIGH_W + LOW_W + 1;

  z_comp_t                     z_q;
  logic signed [   MULT_W-1:0] multiple     [   LEVELS];
  logic signed [ OFFSET_W-1:0] versus_mid   [MIDPOINTS];
  logic        [MIDPOINTS-1:0] nearer_low_q;
  logic signed [ OFFSET_W-1:0] z_wide;
  logic signed [ OFFSET_W-1:0] g_wide;
  logic signed [ OFFSET_W-1:0] offset_q     [   LEVELS];
  logic signed [   HIGH_W-1:0] high         [   LEVELS];
  logic        [    LOW_W-1:0] low          [   LEVELS];
  logic        [PART_SQ_W-1:0] high_sq_q    [   LEVELS];  // high^2
  logic        [PART_SQ_W-1:0] low_sq_q     [   LEVELS];  // low^2
  logic signed [  CROSS_W-1:0] cross_q      [   LEVELS];  // high x low
  logic        [          2:0] rank         [   LEVELS];

  always_ff @(posedge clk) z_q <= in_z;

  // MULTIPLES OF g
  always_comb begin
    multiple[0] = '0;
    multiple[1] = MULT_W'(in_g1);
    multiple[2] = MULT_W'(in_g1) <<< 1;
    multiple[3] = in_g3;
    multiple[4] = MULT_W'(in_g1) <<< 2;
    multiple[5] = in_g5;
    multiple[6] = in_g3 <<< 1;
    multiple[7] = in_g7;
  end

  // MIDPOINT COMPARISONS
  // Bit k - MID_LOW is set when level i is not farther from z / g than level j, for the two
  // levels i < j with i + j - 7 = k. A tie goes to the lower level, and with g = 0 every pair
  // ties. Below the centre z + |k| g is compared with zero, to avoid negating g first.
  // g is never negative, because r_33 and K_c are not.
  always_comb begin
    for (int k = MID_LOW; k <= -MID_LOW; k++) begin
      if (k < 0) versus_mid[k-MID_LOW] = OFFSET_W'(z_q) + OFFSET_W'(multiple[-k]);
      else versus_mid[k-MID_LOW] = OFFSET_W'(z_q) - OFFSET_W'(multiple[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MIDPOINTS; k++) begin
      nearer_low_q[k] <= in_g1 == '0 || versus_mid[k] <= 0;
    end
  end

  // LEVEL OFFSETS
  // z - g a_i with a_i = 2i - 7, each a sum of three terms of z and g. They are formed a stage
  // ahead of the midpoint comparisons, so the square can be split over two stages.
  assign z_wide = OFFSET_W'(in_z);
  assign g_wide = OFFSET_W'(in_g);

  always_ff @(posedge clk) begin
    offset_q[0] <= z_wide + (g_wide <<< 3) - g_wide;
    offset_q[1] <= z_wide + (g_wide <<< 2) + g_wide;
    offset_q[2] <= z_wide + (g_wide <<< 1) + g_wide;
    offset_q[3] <= z_wide + g_wide;
    offset_q[4] <= z_wide - g_wide;
    offset_q[5] <= z_wide - (g_wide <<< 1) - g_wide;
    offset_q[6] <= z_wide - (g_wide <<< 2) - g_wide;
    offset_q[7] <= z_wide - (g_wide <<< 3) + g_wide;
  end

  // PARTIAL SQUARES
  // With x = 2^13 high + low, x^2 = 2^26 high^2 + 2^14 high low + low^2. An offset stays below
  // 15 x 2^22 in magnitude, so high^2 and low^2 each fit in 26 bits.
  always_comb begin
    for (int i = 0; i < LEVELS; i++) begin
      high[i] = offset_q[i][OFFSET_W-1:LOW_W];
      low[i]  = offset_q[i][LOW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LEVELS; i++) begin
      high_sq_q[i] <= PART_SQ_W'((2 * HIGH_W)'(high[i]) * (2 * HIGH_W)'(high[i]));
      low_sq_q[i]  <= low[i] * low[i];
      cross_q[i]   <= CROSS_W'(high[i]) * $signed(CROSS_W'(low[i]));
    end
  end

  // RANKS
  always_comb begin
    for (int i = 0; i < LEVELS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < LEVELS; j++) begin
        if (j < i && nearer_low_q[i+j-(LEVELS-1)-MID_LOW]) rank[i] = rank[i] + 1'b1;
        if (j > i && !nearer_low_q[i+j-(LEVELS-1)-MID_LOW]) rank[i] = rank[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LEVELS; p++) begin
      out_order[p] <= '0;
      for (int i = 0; i < LEVELS; i++) begin
        if (rank[i] == 3'(p)) out_order[p] <= 3'(i);
      end
    end
  end

  // SQUARES
  always_ff @(posedge clk) begin
    for (int i = 0; i < LEVELS; i++) begin
      out_sq[i] <= {high_sq_q[i], low_sq_q[i]} + (SQ_W'(cross_q[i]) <<< (LOW_W + 1));
    end
  end

endmodule
