// Distance order and level weights of the eight 64-QAM levels on one axis.
module gmd_cand_gen_axis
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LEVELS = 8,
    localparam int unsigned MULT_W = COEF_W + 3,  // up to 7 g
    localparam int unsigned SQUARE_W = COEF_W + 6,  // up to 49 g
    localparam int unsigned OFFSET_W = Z_W + 1,
    localparam int unsigned Z_MULT_W = Z_W + 3,  // up to 7 z
    localparam int unsigned W_W = Z_W + 5
) (
    input logic clk,
    input z_comp_t in_z,
    input coef_t in_g,
    input logic signed [MULT_W-1:0] in_g3,
    input logic signed [MULT_W-1:0] in_g5,
    input logic signed [MULT_W-1:0] in_g7,
    input logic [LEVELS/2-1:0][SQUARE_W-1:0] in_square_g,  // g a^2 for |a| = 1, 3, 5, 7
    input logic in_g_zero,  // these three a stage after in_g
    input logic in_g_negative,
    output logic [LEVELS-1:0][2:0] out_order,  // level of each distance rank, two stages later
    output logic [LEVELS-1:0][W_W-1:0] out_w  // by level
);

  localparam int unsigned MIDPOINTS = 2 * LEVELS - 3;  // k = -6 to 6
  localparam int signed MID_LOW = -(LEVELS - 2);

  logic signed [   MULT_W-1:0] multiple     [   LEVELS];
  logic signed [ OFFSET_W-1:0] versus_mid   [MIDPOINTS];
  logic        [MIDPOINTS-1:0] nearer_low_q;
  logic signed [ Z_MULT_W-1:0] level_z_q    [ LEVELS/2];  // |a| z
  logic        [          2:0] rank         [   LEVELS];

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

  // MULTIPLES OF z
  always_ff @(posedge clk) begin
    level_z_q[0] <= Z_MULT_W'(in_z);
    level_z_q[1] <= (Z_MULT_W'(in_z) <<< 1) + Z_MULT_W'(in_z);
    level_z_q[2] <= (Z_MULT_W'(in_z) <<< 2) + Z_MULT_W'(in_z);
    level_z_q[3] <= (Z_MULT_W'(in_z) <<< 3) - Z_MULT_W'(in_z);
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

  // LEVEL WEIGHTS
  // (z - g a)^2 = z^2 + g w with w = g a^2 - 2 a z, so for g > 0 the weight sums of two cells
  // compare as their d^2 do, without a squarer. With g = 0 every weight is zero, so every pair
  // ties as its d^2 does. The weights are negated for g < 0, which never occurs, so the list
  // stays that of the squared offsets for every input.
  always_ff @(posedge clk) begin
    for (int i = 0; i < LEVELS; i++) begin
      logic signed [W_W-1:0] g_part;
      logic signed [W_W-1:0] z_part;
      if (i < LEVELS / 2) begin
        g_part = W_W'(signed'(in_square_g[LEVELS/2-1-i]));
        z_part = W_W'(level_z_q[LEVELS/2-1-i]) <<< 1;
        if (in_g_zero) out_w[i] <= '0;
        else if (in_g_negative) out_w[i] <= -g_part - z_part;
        else out_w[i] <= g_part + z_part;
      end else begin
        g_part = W_W'(signed'(in_square_g[i-LEVELS/2]));
        z_part = W_W'(level_z_q[i-LEVELS/2]) <<< 1;
        if (in_g_zero) out_w[i] <= '0;
        else if (in_g_negative) out_w[i] <= z_part - g_part;
        else out_w[i] <= g_part - z_part;
      end
    end
  end

endmodule
