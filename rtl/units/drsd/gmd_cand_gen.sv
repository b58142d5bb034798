// Soft-layer candidates of a DRSD rotation, or the candidate pairs of a pair rotation.
module gmd_cand_gen
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          gmd_rot_if.dst  rot,
          gmd_cand_if.src cand
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned LEVELS = 8;
  localparam int unsigned CUT = 16;
  localparam int unsigned MULT_W = COEF_W + 3;
  localparam int unsigned SQUARE_W = COEF_W + 6;
  localparam int unsigned W_W = Z_W + 5;
  localparam int unsigned AXIS_BITS = 3;
  localparam int unsigned SOFT = LAYERS - 1;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned COUNTER_SLOTS = MAX_CANDS - CUT;

  typedef struct packed {
    rot_t     rot;
    vec_tag_t tag;
  } carry_t;

  function automatic logic signed [LEVEL_W-1:0] level_of(input logic [2:0] index,
                                                         input logic [1:0] bits);
    return LEVEL_W'(2 * {1'b0, index}) - LEVEL_W'((1 << bits) - 1);
  endfunction

  function automatic logic [2:0] gray(input logic [2:0] index);
    return index ^ (index >> 1);
  endfunction

  logic        [        LATENCY:1]                           valid_q;
  carry_t                                                    carry_q       [1:LATENCY];

  z_comp_t                                                   z_i_q;
  z_comp_t                                                   z_q_q;
  coef_t                                                     g_q;
  logic signed [       MULT_W-1:0]                           g3_q;
  logic signed [       MULT_W-1:0]                           g5_q;
  logic signed [       MULT_W-1:0]                           g7_q;
  logic        [     LEVELS/2-1:0][SQUARE_W-1:0]             square_g_q;
  logic                                                      g_zero_q;
  logic                                                      g_negative_q;

  logic        [       LEVELS-1:0][         2:0]             order_i;
  logic        [       LEVELS-1:0][         2:0]             order_q;
  logic        [       LEVELS-1:0][     W_W-1:0]             w_i;
  logic        [       LEVELS-1:0][     W_W-1:0]             w_q;
  logic        [       LEVELS-1:0][         2:0]             order_i_q     [      4:7];
  logic        [       LEVELS-1:0][         2:0]             order_q_q     [      4:7];
  logic        [       LEVELS-1:0][  LEVELS-1:0]             member;

  logic        [       LEVELS-1:0][         3:0]             row_length;
  logic        [       LEVELS-1:0][  SLOT_W-1:0]             row_offset;
  logic        [       SLOT_W-1:0]                           running;
  logic        [              3:0]                           rows_i;
  logic        [  2*AXIS_BITS-1:0]                           counter_valid;
  point_t      [  2*AXIS_BITS-1:0]                           counter_point;

  logic        [       LEVELS-1:0][  LEVELS-1:0]             member_q;
  logic        [       LEVELS-1:0][  LEVELS-1:0][SLOT_W-1:0] slot_q;
  logic        [COUNTER_SLOTS-1:0]                           extra_valid;
  point_t      [COUNTER_SLOTS-1:0]                           extra_point;
  logic        [COUNTER_SLOTS-1:0]                           extra_valid_q;
  point_t      [COUNTER_SLOTS-1:0]                           extra_point_q;

  logic        [    MAX_CANDS-1:0]                           cand_valid_q;
  point_t      [    MAX_CANDS-1:0]                           cand_q;

  // VALID AND CARRY
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-1:1], rot.valid && !rot.tag.pair};
  end

  always_ff @(posedge clk) begin
    carry_q[1].rot <= rot.rot;
    carry_q[1].tag <= rot.tag;
  end

  for (genvar stage = 2; stage <= LATENCY; stage++) begin : g_carry
    always_ff @(posedge clk) carry_q[stage] <= carry_q[stage-1];
  end

  // MULTIPLES OF g
  always_ff @(posedge clk) begin
    z_i_q <= rot.rot.z[SOFT].re;
    z_q_q <= rot.rot.z[SOFT].im;
    g_q   <= rot.rot.g[SOFT];
    g3_q  <= MULT_W'(rot.rot.g[SOFT]) * MULT_W'(3);
    g5_q  <= MULT_W'(rot.rot.g[SOFT]) * MULT_W'(5);
    g7_q  <= MULT_W'(rot.rot.g[SOFT]) * MULT_W'(7);
  end

  // g a^2 for |a| = 1, 3, 5, 7
  always_ff @(posedge clk) begin
    square_g_q[0] <= SQUARE_W'(g_q);
    square_g_q[1] <= (SQUARE_W'(g3_q) <<< 1) + SQUARE_W'(g3_q);
    square_g_q[2] <= (SQUARE_W'(g5_q) <<< 2) + SQUARE_W'(g5_q);
    square_g_q[3] <= (SQUARE_W'(g7_q) <<< 3) - SQUARE_W'(g7_q);
    g_zero_q      <= g_q == '0;
    g_negative_q  <= g_q < 0;
  end

  // PER-AXIS ORDER
  gmd_cand_gen_axis u_axis_i (
      .clk          (clk),
      .in_z         (z_i_q),
      .in_g         (g_q),
      .in_g3        (g3_q),
      .in_g5        (g5_q),
      .in_g7        (g7_q),
      .in_square_g  (square_g_q),
      .in_g_zero    (g_zero_q),
      .in_g_negative(g_negative_q),
      .out_order    (order_i),
      .out_w        (w_i)
  );

  gmd_cand_gen_axis u_axis_q (
      .clk          (clk),
      .in_z         (z_q_q),
      .in_g         (g_q),
      .in_g3        (g3_q),
      .in_g5        (g5_q),
      .in_g7        (g7_q),
      .in_square_g  (square_g_q),
      .in_g_zero    (g_zero_q),
      .in_g_negative(g_negative_q),
      .out_order    (order_q),
      .out_w        (w_q)
  );

  always_ff @(posedge clk) begin
    order_i_q[4] <= order_i;
    order_q_q[4] <= order_q;
    for (int stage = 5; stage <= 7; stage++) begin
      order_i_q[stage] <= order_i_q[stage-1];
      order_q_q[stage] <= order_q_q[stage-1];
    end
  end

  // NEAREST SIXTEEN
  gmd_cand_gen_member #(
      .W_W(W_W)
  ) u_member (
      .clk       (clk),
      .in_order_i(order_i),
      .in_w_i    (w_i),
      .in_order_q(order_q),
      .in_w_q    (w_q),
      .out_member(member)
  );

  // LIST POSITIONS
  // Members are listed row by row of the rank grid, I rank first.
  always_comb begin
    rows_i = '0;
    for (int p = 0; p < LEVELS; p++) begin
      row_length[p] = '0;
      for (int q = 0; q < LEVELS; q++) row_length[p] = row_length[p] + 4'(member[p][q]);
      rows_i = rows_i + 4'(member[p][0]);
    end
    running = '0;
    for (int p = 0; p < LEVELS; p++) begin
      row_offset[p] = running;
      running       = running + SLOT_W'(row_length[p]);
    end
  end

  // COUNTER-HYPOTHESES
  // For a bit that is constant over the members, the first level in distance order whose
  // label differs, paired with the nearest level of the other axis.
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      for (int b = 0; b < AXIS_BITS; b++) begin
        int                     slot;
        int                     first;
        logic [LEVELS-1:0][2:0] order;
        logic [LEVELS-1:0][2:0] label;
        logic [       3:0]      rows;
        slot  = axis * AXIS_BITS + (AXIS_BITS - 1 - b);
        order = (axis == 0) ? order_i_q[6] : order_q_q[6];
        rows  = (axis == 0) ? rows_i : row_length[0];
        for (int p = 0; p < LEVELS; p++) label[p] = gray(order[p]);
        first = LEVELS - 1;
        for (int p = LEVELS - 1; p > 0; p--) begin
          if (label[p][b] != label[0][b]) first = p;
        end
        counter_valid[slot] = carry_q[6].tag.counter_hyp && 4'(first) >= rows;
        if (axis == 0) begin
          counter_point[slot].i = level_of(order[first], 2'd3);
          counter_point[slot].q = level_of(order_q_q[6][0], 2'd3);
        end else begin
          counter_point[slot].i = level_of(order_i_q[6][0], 2'd3);
          counter_point[slot].q = level_of(order[first], 2'd3);
        end
      end
    end

    // Two bits of one axis can name the same point.
    for (int slot = 1; slot < 2 * AXIS_BITS; slot++) begin
      for (int other = 0; other < slot; other++) begin
        if (counter_valid[other] && counter_point[other] == counter_point[slot]) begin
          counter_valid[slot] = 1'b0;
        end
      end
    end

    // At most two remain, kept in bit order.
    extra_valid = '0;
    extra_point = '0;
    for (int slot = 0; slot < 2 * AXIS_BITS; slot++) begin
      if (counter_valid[slot] && !extra_valid[COUNTER_SLOTS-1]) begin
        if (extra_valid[0]) begin
          extra_valid[1] = 1'b1;
          extra_point[1] = counter_point[slot];
        end else begin
          extra_valid[0] = 1'b1;
          extra_point[0] = counter_point[slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    member_q      <= member;
    extra_valid_q <= extra_valid;
    extra_point_q <= extra_point;
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) slot_q[p][q] <= row_offset[p] + SLOT_W'(q);
    end
  end

  // CANDIDATE LIST
  // QPSK and 16-QAM list every point in point index order n = 2^c i_I + i_Q.
  always_ff @(posedge clk) begin
    cand_valid_q <= '0;
    cand_q       <= '0;
    case (carry_q[LATENCY-1].rot.layer_qam[SOFT])
      QAM_4, QAM_16: begin
        for (int n = 0; n < CUT; n++) begin
          logic [1:0] bits;
          bits = (carry_q[LATENCY-1].rot.layer_qam[SOFT] == QAM_4) ? 2'd1 : 2'd2;
          if (n < (1 << (2 * bits))) begin
            cand_valid_q[n] <= 1'b1;
            cand_q[n].i     <= level_of(3'(n >> bits), bits);
            cand_q[n].q     <= level_of(3'(n & ((1 << bits) - 1)), bits);
          end
        end
      end
      QAM_64: begin
        for (int s = 0; s < CUT; s++) begin
          point_t chosen;
          chosen = '0;
          for (int p = 0; p < LEVELS; p++) begin
            for (int q = 0; q < LEVELS; q++) begin
              if (member_q[p][q] && slot_q[p][q] == SLOT_W'(s)) begin
                chosen.i = chosen.i | level_of(order_i_q[7][p], 2'd3);
                chosen.q = chosen.q | level_of(order_q_q[7][q], 2'd3);
              end
            end
          end
          cand_valid_q[s] <= 1'b1;
          cand_q[s]       <= chosen;
        end
        cand_valid_q[MAX_CANDS-1:CUT] <= extra_valid_q;
        cand_q[MAX_CANDS-1:CUT]       <= extra_point_q;
      end
      default: ;
    endcase
  end

  // PAIR ROTATIONS
  logic                     pair_valid;
  logic     [  SLICE_W-1:0] pair_slice;
  logic                     pair_last_slice;
  rot_t                     pair_rot;
  vec_tag_t                 pair_tag;
  logic     [MAX_CANDS-1:0] pair_cand_valid;
  point_t   [MAX_CANDS-1:0] pair_cand_b;
  point_t   [MAX_CANDS-1:0] pair_cand_a;

  gmd_cand_pair u_pair (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (rot.valid && rot.tag.pair),
      .in_rot        (rot.rot),
      .in_tag        (rot.tag),
      .out_valid     (pair_valid),
      .out_slice     (pair_slice),
      .out_last_slice(pair_last_slice),
      .out_rot       (pair_rot),
      .out_tag       (pair_tag),
      .out_cand_valid(pair_cand_valid),
      .out_cand_b    (pair_cand_b),
      .out_cand_a    (pair_cand_a)
  );

  // OUTPUT
  // The sequencer lets no one-stream vector in before the pair records in flight have retired,
  // so the two paths never drive the output in the same cycle.
  assign cand.valid      = valid_q[LATENCY] || pair_valid;
  assign cand.rot        = pair_valid ? pair_rot : carry_q[LATENCY].rot;
  assign cand.tag        = pair_valid ? pair_tag : carry_q[LATENCY].tag;
  assign cand.cand_valid = pair_valid ? pair_cand_valid : cand_valid_q;
  assign cand.cand       = pair_valid ? pair_cand_b : cand_q;
  assign cand.slice      = pair_valid ? pair_slice : '0;
  assign cand.last_slice = pair_valid ? pair_last_slice : 1'b1;
  assign cand.cand2      = pair_valid ? pair_cand_a : '0;

endmodule
