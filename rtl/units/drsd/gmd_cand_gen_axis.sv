// Distance order and squared offsets of the eight 64-QAM levels on one axis.
module gmd_cand_gen_axis
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LEVELS = 8,
    localparam int unsigned MULT_W = COEF_W + 3,  // up to 7 g
    localparam int unsigned OFFSET_W = Z_W + 1,
    localparam int unsigned SQ_W = 2 * OFFSET_W - 2
) (
    input  logic                                      clk,
    input  z_comp_t                                   in_z,
    input  coef_t                                     in_g,
    input  logic signed [        MULT_W-1:0]          in_g3,
    input  logic signed [        MULT_W-1:0]          in_g5,
    input  logic signed [        MULT_W-1:0]          in_g7,
    output logic        [LEVELS-1:0][       2:0]      out_order,  // level of each distance rank, two stages later
    output logic        [LEVELS-1:0][  SQ_W-1:0]      out_sq      // by level
);

  localparam int unsigned MIDPOINTS = 2 * LEVELS - 3;  // k = -6 to 6
  localparam int signed MID_LOW = -(LEVELS - 2);

  logic signed [  MULT_W-1:0] multiple [LEVELS];
  logic signed [OFFSET_W-1:0] versus_mid [MIDPOINTS];
  logic        [MIDPOINTS-1:0] nearer_low_q;
  logic signed [OFFSET_W-1:0] offset_q [LEVELS];
  logic        [         2:0] rank     [LEVELS];

  // MULTIPLES OF g
  always_comb begin
    multiple[0] = '0;
    multiple[1] = MULT_W'(in_g);
    multiple[2] = MULT_W'(in_g) <<< 1;
    multiple[3] = in_g3;
    multiple[4] = MULT_W'(in_g) <<< 2;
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
      if (k < 0) versus_mid[k-MID_LOW] = OFFSET_W'(in_z) + OFFSET_W'(multiple[-k]);
      else versus_mid[k-MID_LOW] = OFFSET_W'(in_z) - OFFSET_W'(multiple[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MIDPOINTS; k++) begin
      nearer_low_q[k] <= in_g == '0 || versus_mid[k] <= 0;
    end
  end

  // LEVEL OFFSETS
  always_ff @(posedge clk) begin
    for (int i = 0; i < LEVELS; i++) begin
      if (i < LEVELS / 2) offset_q[i] <= OFFSET_W'(in_z) + OFFSET_W'(multiple[LEVELS-1-2*i]);
      else offset_q[i] <= OFFSET_W'(in_z) - OFFSET_W'(multiple[2*i-(LEVELS-1)]);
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
      out_sq[i] <= SQ_W'((2 * OFFSET_W)'(offset_q[i]) * (2 * OFFSET_W)'(offset_q[i]));
    end
  end

endmodule
