// Eight nearest points of one estimate in QPSK, 16-QAM or 64-QAM, one estimate per cycle.
module gmd_cand_pair_near
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned IN_W = 28,
    localparam int unsigned LEVELS = 8,
    localparam int unsigned CUT = PAIR_BASE
) (
    input  logic                          clk,
    input  logic signed [  IN_W-1:0]      in_z_i,
    input  logic signed [  IN_W-1:0]      in_z_q,
    input  coef_t                         in_g,
    input  logic        [ QAM_W-1:0]      in_code,
    output logic        [   CUT-1:0]      out_valid,    // first min(8, M) entries
    output point_t      [   CUT-1:0]      out_point,    // nearest first
    output logic        [LEVELS-1:0][2:0] out_order_i,  // grid index of each I rank
    output logic        [LEVELS-1:0][2:0] out_order_q,
    output logic        [LEVELS-1:0]      out_used_i,   // I levels of the eight, by grid index
    output logic        [LEVELS-1:0]      out_used_q
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned MIDPOINTS = 2 * LEVELS - 3;  // m = -6 to 6
  localparam int signed MID_LOW = -(LEVELS - 2);
  localparam int unsigned G_W = COEF_W + 6;  // up to 49 g
  localparam int unsigned Z_MULT_W = IN_W + 3;  // up to 7 z
  localparam int unsigned VERSUS_W = IN_W + 2;
  localparam int unsigned W_W = IN_W + 5;
  localparam int unsigned SUM_W = W_W + 1;
  localparam int unsigned COUNT_W = 6;

  // Grid index a stands for the level 2a - 7 of the 64-QAM axis, so the smaller constellations
  // use the middle indices and every midpoint between two levels is a multiple m g.
  function automatic logic in_stair(input int p, input int q);
    return (p + 1) * (q + 1) <= CUT;
  endfunction

  function automatic int unsigned axis_levels(input logic [QAM_W-1:0] code);
    return code == QAM_4 ? 2 : code == QAM_16 ? 4 : 8;
  endfunction

  function automatic logic signed [LEVEL_W-1:0] level_of(input logic [2:0] index);
    return LEVEL_W'(2 * {1'b0, index}) - LEVEL_W'(LEVELS - 1);
  endfunction

  // STAGE 1, MULTIPLES
  logic signed [IN_W-1:0] z_i_q;
  logic signed [IN_W-1:0] z_q_q;
  logic signed [Z_MULT_W-1:0] z3_i_q;
  logic signed [Z_MULT_W-1:0] z5_i_q;
  logic signed [Z_MULT_W-1:0] z7_i_q;
  logic signed [Z_MULT_W-1:0] z3_q_q;
  logic signed [Z_MULT_W-1:0] z5_q_q;
  logic signed [Z_MULT_W-1:0] z7_q_q;
  logic signed [G_W-1:0] g1_q;
  logic signed [G_W-1:0] g3_q;
  logic signed [G_W-1:0] g5_q;
  logic signed [G_W-1:0] g9_q;
  logic signed [G_W-1:0] g25_q;
  logic signed [G_W-1:0] g49_q;
  logic [QAM_W-1:0] code_q[1:3];
  logic g_zero_q[2:3];

  always_ff @(posedge clk) begin
    z_i_q     <= in_z_i;
    z_q_q     <= in_z_q;
    z3_i_q    <= (Z_MULT_W'(in_z_i) <<< 1) + Z_MULT_W'(in_z_i);
    z5_i_q    <= (Z_MULT_W'(in_z_i) <<< 2) + Z_MULT_W'(in_z_i);
    z7_i_q    <= (Z_MULT_W'(in_z_i) <<< 3) - Z_MULT_W'(in_z_i);
    z3_q_q    <= (Z_MULT_W'(in_z_q) <<< 1) + Z_MULT_W'(in_z_q);
    z5_q_q    <= (Z_MULT_W'(in_z_q) <<< 2) + Z_MULT_W'(in_z_q);
    z7_q_q    <= (Z_MULT_W'(in_z_q) <<< 3) - Z_MULT_W'(in_z_q);
    g1_q      <= G_W'(in_g);
    g3_q      <= (G_W'(in_g) <<< 1) + G_W'(in_g);
    g5_q      <= (G_W'(in_g) <<< 2) + G_W'(in_g);
    g9_q      <= (G_W'(in_g) <<< 3) + G_W'(in_g);
    g25_q     <= (G_W'(in_g) <<< 4) + (G_W'(in_g) <<< 3) + G_W'(in_g);
    g49_q     <= (G_W'(in_g) <<< 5) + (G_W'(in_g) <<< 4) + G_W'(in_g);
    code_q[1] <= in_code;
  end

  for (genvar stage = 2; stage <= 3; stage++) begin : g_code
    always_ff @(posedge clk) code_q[stage] <= code_q[stage-1];
  end

  // STAGE 2, MIDPOINTS AND LEVEL WEIGHTS
  // Over the points of one estimate, d^2 = z^2 + g w with w = g l^2 - 2 l z per axis, so for g > 0
  // the sums of w order the points exactly as d^2 and need no multiplier. With g = 0 every
  // distance ties.
  logic signed [G_W-1:0] multiple_g[LEVELS-1];  // m g for m = 0 to 6
  logic signed [G_W-1:0] square_g[LEVELS/2];  // g l^2 by |l| = 1, 3, 5, 7
  logic signed [Z_MULT_W-1:0] level_z_i[LEVELS/2];  // |l| z
  logic signed [Z_MULT_W-1:0] level_z_q[LEVELS/2];
  logic [MIDPOINTS-1:0] nearer_low_i_q;
  logic [MIDPOINTS-1:0] nearer_low_q_q;
  logic signed [W_W-1:0] w_i_q[LEVELS];
  logic signed [W_W-1:0] w_q_q[LEVELS];

  always_comb begin
    multiple_g[0] = '0;
    multiple_g[1] = g1_q;
    multiple_g[2] = g1_q <<< 1;
    multiple_g[3] = g3_q;
    multiple_g[4] = g1_q <<< 2;
    multiple_g[5] = g5_q;
    multiple_g[6] = g3_q <<< 1;
    square_g      = '{g1_q, g9_q, g25_q, g49_q};
    level_z_i     = '{Z_MULT_W'(z_i_q), z3_i_q, z5_i_q, z7_i_q};
    level_z_q     = '{Z_MULT_W'(z_q_q), z3_q_q, z5_q_q, z7_q_q};
  end

  // Bit m - MID_LOW is set when the lower of two levels with midpoint m g is not farther, a tie
  // going to the lower level.
  always_ff @(posedge clk) begin
    for (int m = MID_LOW; m <= -MID_LOW; m++) begin
      logic signed [VERSUS_W-1:0] versus_i;
      logic signed [VERSUS_W-1:0] versus_q;
      if (m < 0) begin
        versus_i = VERSUS_W'(z_i_q) + VERSUS_W'(multiple_g[-m]);
        versus_q = VERSUS_W'(z_q_q) + VERSUS_W'(multiple_g[-m]);
      end else begin
        versus_i = VERSUS_W'(z_i_q) - VERSUS_W'(multiple_g[m]);
        versus_q = VERSUS_W'(z_q_q) - VERSUS_W'(multiple_g[m]);
      end
      nearer_low_i_q[m-MID_LOW] <= g1_q == '0 || versus_i <= 0;
      nearer_low_q_q[m-MID_LOW] <= g1_q == '0 || versus_q <= 0;
    end
    for (int a = 0; a < LEVELS; a++) begin
      if (a < LEVELS / 2) begin
        w_i_q[a] <= W_W'(square_g[LEVELS/2-1-a]) + (W_W'(level_z_i[LEVELS/2-1-a]) <<< 1);
        w_q_q[a] <= W_W'(square_g[LEVELS/2-1-a]) + (W_W'(level_z_q[LEVELS/2-1-a]) <<< 1);
      end else begin
        w_i_q[a] <= W_W'(square_g[a-LEVELS/2]) - (W_W'(level_z_i[a-LEVELS/2]) <<< 1);
        w_q_q[a] <= W_W'(square_g[a-LEVELS/2]) - (W_W'(level_z_q[a-LEVELS/2]) <<< 1);
      end
    end
    g_zero_q[2] <= g1_q == '0;
  end

  always_ff @(posedge clk) g_zero_q[3] <= g_zero_q[2];

  // STAGE 3, PER-AXIS ORDER AND CELL WEIGHTS
  // Cell (p, q) of the rank grid holds the I level of I rank p and the Q level of Q rank q. The
  // eight nearest form a staircase in it, so only cells with (p + 1)(q + 1) <= 8 can be members.
  logic [LEVELS-1:0] available;
  logic [2:0] rank_i[LEVELS];
  logic [2:0] rank_q[LEVELS];
  logic [LEVELS-1:0][2:0] order_i;
  logic [LEVELS-1:0][2:0] order_q;
  logic [LEVELS-1:0][2:0] order_i_q[3:STAGES];
  logic [LEVELS-1:0][2:0] order_q_q[3:STAGES];
  logic signed [SUM_W-1:0] sum_q[LEVELS][LEVELS];

  always_comb begin
    for (int a = 0; a < LEVELS; a++) begin
      available[a] = 2 * a >= LEVELS - axis_levels(code_q[2]) &&
          2 * a < LEVELS + axis_levels(code_q[2]);
    end
    for (int a = 0; a < LEVELS; a++) begin
      rank_i[a] = '0;
      rank_q[a] = '0;
      for (int b = 0; b < LEVELS; b++) begin
        if (available[b] && b < a) begin
          rank_i[a] = rank_i[a] + 3'(nearer_low_i_q[a+b-(LEVELS-1)-MID_LOW]);
          rank_q[a] = rank_q[a] + 3'(nearer_low_q_q[a+b-(LEVELS-1)-MID_LOW]);
        end
        if (available[b] && b > a) begin
          rank_i[a] = rank_i[a] + 3'(!nearer_low_i_q[a+b-(LEVELS-1)-MID_LOW]);
          rank_q[a] = rank_q[a] + 3'(!nearer_low_q_q[a+b-(LEVELS-1)-MID_LOW]);
        end
      end
    end
    for (int p = 0; p < LEVELS; p++) begin
      order_i[p] = '0;
      order_q[p] = '0;
      for (int a = 0; a < LEVELS; a++) begin
        if (available[a] && rank_i[a] == 3'(p)) order_i[p] = 3'(a);
        if (available[a] && rank_q[a] == 3'(p)) order_q[p] = 3'(a);
      end
    end
  end

  always_ff @(posedge clk) begin
    order_i_q[3] <= order_i;
    order_q_q[3] <= order_q;
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        if (in_stair(p, q)) sum_q[p][q] <= SUM_W'(w_i_q[order_i[p]]) + SUM_W'(w_q_q[order_q[q]]);
        else sum_q[p][q] <= '0;
      end
    end
  end

  for (genvar stage = 4; stage <= STAGES; stage++) begin : g_order
    always_ff @(posedge clk) begin
      order_i_q[stage] <= order_i_q[stage-1];
      order_q_q[stage] <= order_q_q[stage-1];
    end
  end

  // STAGE 4, CROSS COMPARISONS AND MEMBERSHIP
  // For A = (p, q) and B = (p2, q2) with p < p2 and q > q2, A comes first on equal distance,
  // because its I offset is not larger and, where equal, its I level is the lower one.
  logic ahead[LEVELS][LEVELS][LEVELS][LEVELS];
  logic [COUNT_W-1:0] count[LEVELS][LEVELS];
  logic [LEVELS-1:0][LEVELS-1:0] member_q;

  always_comb begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        for (int p2 = 0; p2 < LEVELS; p2++) begin
          for (int q2 = 0; q2 < LEVELS; q2++) begin
            logic crossing;
            crossing = in_stair(p, q) && in_stair(p2, q2) && p < p2 && q > q2;
            ahead[p][q][p2][q2] = crossing && (g_zero_q[3] || sum_q[p][q] <= sum_q[p2][q2]);
          end
        end
      end
    end
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        count[p][q] = COUNT_W'((p + 1) * (q + 1) - 1);
        for (int p2 = 0; p2 < LEVELS; p2++) begin
          for (int q2 = 0; q2 < LEVELS; q2++) begin
            logic wins;
            logic loses;
            wins  = in_stair(p2, q2) && p2 < p && q2 > q && q2 < axis_levels(code_q[3]);
            loses = in_stair(p2, q2) && p2 > p && q2 < q && p2 < axis_levels(code_q[3]);
            if (wins && ahead[p2][q2][p][q]) count[p][q] = count[p][q] + 1'b1;
            if (loses && !ahead[p][q][p2][q2]) count[p][q] = count[p][q] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        member_q[p][q] <= in_stair(p, q) && p < axis_levels(code_q[3]) &&
            q < axis_levels(code_q[3]) && count[p][q] < COUNT_W'(CUT);
      end
    end
  end

  // STAGE 5, LIST SHAPE, POINTS AND USED LEVELS
  logic [CUT-1:0] shape_valid;
  logic [CUT-1:0][2:0] shape_row;
  logic [CUT-1:0][2:0] shape_column;

  gmd_cand_pair_shape u_shape (
      .member(member_q),
      .valid (shape_valid),
      .row   (shape_row),
      .column(shape_column)
  );

  always_ff @(posedge clk) begin
    for (int s = 0; s < CUT; s++) begin
      out_point[s].i <= level_of(order_i_q[4][shape_row[s]]);
      out_point[s].q <= level_of(order_q_q[4][shape_column[s]]);
    end
    out_valid  <= shape_valid;
    out_used_i <= '0;
    out_used_q <= '0;
    for (int p = 0; p < LEVELS; p++) begin
      if (member_q[p][0]) out_used_i[order_i_q[4][p]] <= 1'b1;
      if (member_q[0][p]) out_used_q[order_q_q[4][p]] <= 1'b1;
    end
  end

  assign out_order_i = order_i_q[STAGES];
  assign out_order_q = order_q_q[STAGES];

endmodule
