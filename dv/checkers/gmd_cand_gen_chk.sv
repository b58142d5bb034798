// Interface timing and candidate lists of gmd_cand_gen in both DRSD forms, bound to every instance.
module gmd_cand_gen_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned LATENCY = 8,
    parameter int unsigned PAIR_LATENCY = CAND_PAIR_LATENCY
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input rot_t                 in_rot,
    input vec_tag_t             in_tag,
    input logic                 out_valid,
    input rot_t                 out_rot,
    input vec_tag_t             out_tag,
    input logic [MAX_CANDS-1:0] out_cand_valid,
    input point_t [MAX_CANDS-1:0] out_cand,
    input logic [SLICE_W-1:0]   out_slice,
    input logic                 out_last_slice,
    input point_t [MAX_CANDS-1:0] out_cand2
);

  // ARMING
  // Properties start only after an edge past the first has sampled rst_n low. At 0 ns the copy of
  // clk in one module can rise from its random start value while another's does not, so the first
  // edge sees start values that the rest of the block never clocked. Both initializers are needed.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;  // an edge came before this one
  logic reset_sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always_ff @(posedge clk) begin
    clocked <= 1'b1;
    if (clocked && !rst_n) reset_sampled <= 1'b1;
  end

  assign armed = rst_n && reset_sampled;

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);
  localparam int unsigned SOFT = LAYERS - 1;
  localparam int unsigned NEAREST = 16;
  localparam int unsigned LABEL_W = 6;  // both axes of 64-QAM

  logic [COUNT_W-1:0] since_reset;
  int unsigned        count;
  logic [QAM_W-1:0]   code;

  logic [LABEL_W-1:0] member_and;
  logic [LABEL_W-1:0] member_or;
  logic [LABEL_W-1:0] fixed_bits;  // label bits shared by the 16 nearest
  logic [LABEL_W-1:0] countered;
  int unsigned        fixed_count;
  logic               members_distinct;
  logic               extras_distinct;
  logic               extras_opposed;
  logic               levels_legal;
  logic               index_order;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  assign count = $countones(out_cand_valid);
  assign code  = out_rot.layer_qam[SOFT];

  logic in_one, in_pair, out_one, out_pair;

  assign in_one   = in_valid && !in_tag.pair;
  assign in_pair  = in_valid && in_tag.pair;
  assign out_one  = out_valid && !out_tag.pair;
  assign out_pair = out_valid && out_tag.pair;

  // POINT LABELS
  function automatic logic [2:0] axis_label(input logic signed [LEVEL_W-1:0] level);
    int index;
    index = (int'(level) + 7) / 2;
    return 3'(index ^ (index >> 1));
  endfunction

  function automatic logic [LABEL_W-1:0] labels(input point_t point);
    return {axis_label(point.i), axis_label(point.q)};
  endfunction

  function automatic logic level_ok(input logic signed [LEVEL_W-1:0] level, input int top);
    return level[0] && int'(level) >= -top && int'(level) <= top;
  endfunction

  // CANDIDATE SET
  always_comb begin
    int top;
    int bits;
    top = (1 << qam_axis_bits(code)) - 1;
    bits = qam_axis_bits(code);
    member_and = '1;
    member_or = '0;
    members_distinct = 1'b1;
    extras_distinct = 1'b1;
    extras_opposed = 1'b1;
    levels_legal = 1'b1;
    index_order = 1'b1;
    countered = '0;
    for (int s = 0; s < MAX_CANDS; s++) begin
      if (out_cand_valid[s]) begin
        if (!level_ok(out_cand[s].i, top) || !level_ok(out_cand[s].q, top)) levels_legal = 1'b0;
        if (s < (1 << (2 * bits)) && (int'(out_cand[s].i) != 2 * (s >> bits) - top
                                      || int'(out_cand[s].q) != 2 * (s & top) - top))
          index_order = 1'b0;
        for (int t = 0; t < s; t++) if (out_cand[s] == out_cand[t]) begin
          if (s < NEAREST) members_distinct = 1'b0;
          else extras_distinct = 1'b0;
        end
      end
    end
    for (int s = 0; s < NEAREST; s++) begin
      member_and &= labels(out_cand[s]);
      member_or |= labels(out_cand[s]);
    end
    fixed_bits = member_and | ~member_or;
    fixed_count = $countones(fixed_bits);
    for (int s = NEAREST; s < MAX_CANDS; s++) begin
      if (out_cand_valid[s]) begin
        if (((labels(out_cand[s]) ^ member_and) & fixed_bits) == '0) extras_opposed = 1'b0;
        countered |= (labels(out_cand[s]) ^ member_and) & fixed_bits;
      end
    end
  end

  // INPUT
  in_soft_constellation :
  assert property (in_valid |-> in_rot.layer_qam[SOFT] inside {QAM_4, QAM_16, QAM_64});
  in_soft_gain_sign :
  assert property (in_valid |-> !in_rot.g[SOFT][COEF_W-1]);

  // FIXED LATENCY
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  out_valid_delay :
  assert property (out_one == (since_reset == COUNT_W'(LATENCY) && $past(in_one, LATENCY)));
  out_rot_delay :
  assert property (out_one |-> out_rot == $past(in_rot, LATENCY));
  out_tag_delay :
  assert property (out_one |-> out_tag == $past(in_tag, LATENCY));
  out_one_stream_fields :
  assert property (out_one |-> out_slice == '0 && out_last_slice && out_cand2 == '0);

  // CANDIDATE LIST
  out_cands_packed :
  assert property (out_valid |-> (out_cand_valid & (out_cand_valid + 1'b1)) == '0);
  out_count_qpsk :
  assert property (out_one && code == QAM_4 |-> count == 4);
  out_count_16qam :
  assert property (out_one && code == QAM_16 |-> count == 16);
  out_count_64qam :
  assert property (out_one && code == QAM_64 |-> count inside {[16 : MAX_CANDS]});
  out_count_no_counter_hyp :
  assert property (out_one && code == QAM_64 && !out_tag.counter_hyp |-> count == 16);
  out_levels_legal :
  assert property (out_one |-> levels_legal);
  out_full_set_in_index_order :
  assert property (out_one && code inside {QAM_4, QAM_16} |-> index_order);

  // COUNTER-HYPOTHESES
  // At most two label bits can be shared by 16 distinct points of the 8 x 8 grid, so at most two
  // points survive the duplicate removal.
  out_nearest_distinct :
  assert property (out_one && code == QAM_64 |-> members_distinct);
  out_fixed_bits_bound :
  assert property (out_one && code == QAM_64 |-> fixed_count <= 2);
  out_counter_hyp_bound :
  assert property (out_one && code == QAM_64 |-> count <= NEAREST + fixed_count);
  out_counter_hyp_new :
  assert property (out_one && code == QAM_64 |-> extras_distinct);
  out_counter_hyp_opposes :
  assert property (out_one && code == QAM_64 |-> extras_opposed);
  out_counter_hyp_covers :
  assert property (out_one && code == QAM_64 && out_tag.counter_hyp |-> countered == fixed_bits);

  // PAIR ROTATIONS
  // A pair rotation leaves as slices 0 to 3 in consecutive cycles from PAIR_LATENCY on. The pairs
  // of a rotation are gathered over its slices and judged on the last one.
  localparam int unsigned PAIR_SPAN = PAIR_LATENCY + PAIR_SLICES - 1;
  localparam int unsigned SINCE_W = $clog2(PAIR_SPAN + 2);
  localparam int unsigned GRID = 64;

  logic [PAIR_SPAN:1] pair_history;
  logic [SINCE_W-1:0] since_pair;  // cycles since the last pair rotation, less one

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_history <= '0;
      since_pair   <= SINCE_W'(PAIR_SPAN + 1);
    end else begin
      pair_history <= {pair_history[PAIR_SPAN-1:1], in_pair};
      if (in_pair) since_pair <= '0;
      else if (since_pair != SINCE_W'(PAIR_SPAN + 1)) since_pair <= since_pair + 1'b1;
    end
  end

  function automatic int axis_bits(input logic [QAM_W-1:0] qam);
    return int'(qam_axis_bits(qam));
  endfunction

  // Grid index of a level on the 64-QAM axis, 0 to 7
  function automatic int grid_of(input logic signed [LEVEL_W-1:0] level);
    return (int'(level) + 7) / 2;
  endfunction

  // Bit slots of a point in record order, slot 0 in bit 0
  function automatic logic [LABEL_W-1:0] slot_bits(input point_t point,
                                                   input logic [QAM_W-1:0] qam);
    int c;
    int index;
    logic [LABEL_W-1:0] bits;
    c = axis_bits(qam);
    bits = '0;
    for (int axis = 0; axis < 2; axis++) begin
      index = (int'(axis == 0 ? point.i : point.q) + (1 << c) - 1) / 2;
      index = index ^ (index >> 1);
      for (int j = 0; j < c; j++) bits[axis*c+j] = 1'((index >> (c - 1 - j)) & 1);
    end
    return bits;
  endfunction

  logic [GRID*GRID-1:0] seen_q, seen_next;
  logic [7:0] b_use_q[GRID], b_use_next[GRID];
  logic [LABEL_W-1:0] b_ones_q, b_zeros_q, a_ones_q, a_zeros_q;
  logic [LABEL_W-1:0] b_ones_next, b_zeros_next, a_ones_next, a_zeros_next;
  int unsigned pair_count_q, pair_count_next;
  logic repeated_q, repeated_next;
  logic pair_levels_legal;
  int unsigned base_points;  // x_b listed more than once, the base set of b
  int unsigned single_points;  // x_b listed once, counter-hypotheses of b
  int unsigned base_count;
  int unsigned code_b_bits, code_a_bits;
  logic [LABEL_W-1:0] slot_mask_b, slot_mask_a;

  always_comb begin
    int top_b;
    int top_a;
    code_b_bits = axis_bits(out_rot.layer_qam[SOFT]);
    code_a_bits = axis_bits(out_rot.layer_qam[SOFT-1]);
    top_b = (1 << code_b_bits) - 1;
    top_a = (1 << code_a_bits) - 1;
    slot_mask_b = LABEL_W'((1 << (2 * code_b_bits)) - 1);
    slot_mask_a = LABEL_W'((1 << (2 * code_a_bits)) - 1);
    if (out_slice == '0) begin
      seen_next = '0;
      for (int n = 0; n < GRID; n++) b_use_next[n] = '0;
      b_ones_next = '0;
      b_zeros_next = '0;
      a_ones_next = '0;
      a_zeros_next = '0;
      pair_count_next = 0;
      repeated_next = 1'b0;
    end else begin
      seen_next = seen_q;
      b_use_next = b_use_q;
      b_ones_next = b_ones_q;
      b_zeros_next = b_zeros_q;
      a_ones_next = a_ones_q;
      a_zeros_next = a_zeros_q;
      pair_count_next = pair_count_q;
      repeated_next = repeated_q;
    end
    pair_levels_legal = 1'b1;
    for (int s = 0; s < MAX_CANDS; s++) begin
      if (out_cand_valid[s]) begin
        int b_index;
        int pair_index;
        if (!level_ok(
                out_cand[s].i, top_b
            ) || !level_ok(
                out_cand[s].q, top_b
            ) || !level_ok(
                out_cand2[s].i, top_a
            ) || !level_ok(
                out_cand2[s].q, top_a
            )) begin
          pair_levels_legal = 1'b0;
        end
        b_index = 8 * grid_of(out_cand[s].i) + grid_of(out_cand[s].q);
        pair_index = GRID * b_index + 8 * grid_of(out_cand2[s].i) + grid_of(out_cand2[s].q);
        if (seen_next[pair_index]) repeated_next = 1'b1;
        seen_next[pair_index] = 1'b1;
        b_use_next[b_index] = b_use_next[b_index] + 1'b1;
        b_ones_next = b_ones_next | slot_bits(out_cand[s], out_rot.layer_qam[SOFT]);
        b_zeros_next = b_zeros_next | ~slot_bits(out_cand[s], out_rot.layer_qam[SOFT]);
        a_ones_next = a_ones_next | slot_bits(out_cand2[s], out_rot.layer_qam[SOFT-1]);
        a_zeros_next = a_zeros_next | ~slot_bits(out_cand2[s], out_rot.layer_qam[SOFT-1]);
        pair_count_next++;
      end
    end
    base_points   = 0;
    single_points = 0;
    for (int n = 0; n < GRID; n++) begin
      if (b_use_next[n] > 8'd1) base_points++;
      if (b_use_next[n] == 8'd1) single_points++;
    end
    base_count = (code_b_bits == 1 ? 4 : PAIR_BASE) * (code_a_bits == 1 ? 4 : PAIR_BASE);
  end

  always_ff @(posedge clk) begin
    if (out_pair) begin
      seen_q       <= seen_next;
      b_use_q      <= b_use_next;
      b_ones_q     <= b_ones_next;
      b_zeros_q    <= b_zeros_next;
      a_ones_q     <= a_ones_next;
      a_zeros_q    <= a_zeros_next;
      pair_count_q <= pair_count_next;
      repeated_q   <= repeated_next;
    end
  end

  in_pair_spacing :
  assert property (in_pair |-> since_pair >= SINCE_W'(PAIR_SLICES - 1));
  in_pair_constellations :
  assert property (in_pair |-> in_rot.layer_qam[SOFT-1] inside {QAM_4, QAM_16, QAM_64}
                   && !in_rot.g[SOFT-1][COEF_W-1]);
  // A one-stream rotation must not reach the output while the last pair rotation still sends
  // slices, which the sequencer's wait on a change of form ensures.
  in_form_change :
  assert property (in_one |-> since_pair >= SINCE_W'(PAIR_SPAN - LATENCY));

  out_pair_timing :
  assert property (out_pair == |pair_history[PAIR_SPAN:PAIR_LATENCY]);
  for (genvar slice = 0; slice < PAIR_SLICES; slice++) begin : g_slice
    out_pair_slice :
    assert property (pair_history[PAIR_LATENCY+slice] |-> out_pair && out_slice == SLICE_W'(slice)
                     && out_last_slice == (slice == PAIR_SLICES - 1)
                     && out_rot == $past(
        in_rot, PAIR_LATENCY + slice
    ) && out_tag == $past(
        in_tag, PAIR_LATENCY + slice
    ));
  end

  out_pair_levels_legal :
  assert property (out_pair |-> pair_levels_legal);
  out_pair_distinct :
  assert property (out_pair && out_last_slice |-> !repeated_next);
  out_pair_base_points :
  assert property (out_pair && out_last_slice |-> base_points == (code_b_bits == 1 ? 4 : PAIR_BASE));
  out_pair_count :
  assert property (out_pair && out_last_slice |-> pair_count_next >= base_count
                   && pair_count_next <= MAX_PAIR_CANDS
                   && pair_count_next <= base_count + 6
                   && (out_tag.counter_hyp || pair_count_next == base_count));
  out_pair_counter_hyp_covers :
  assert property (out_pair && out_last_slice && out_tag.counter_hyp |->
                   ((b_ones_next & b_zeros_next) | ~slot_mask_b) == '1
                   && ((a_ones_next & a_zeros_next) | ~slot_mask_a) == '1);

  // PAIR COVER POINTS
  // The covers of the stream mixes stay unnamed in one flat loop, so that the coverage report
  // names each by its loop index and keeps the nine apart.
  for (genvar mix = 0; mix < 9; mix++) begin : g_cover_mix
    cover property (out_pair && out_last_slice && out_rot.layer_qam[SOFT] == QAM_W'(mix / 3 + 1)
                    && out_rot.layer_qam[SOFT-1] == QAM_W'(mix % 3 + 1));
  end
  cover_counter_hyp_of_b :
  cover property (out_pair && out_last_slice && single_points > 0);
  cover_counter_hyp_of_a :
  cover property (out_pair && out_last_slice && pair_count_next > base_count + single_points);
  cover_eleven_estimates :
  cover property (out_pair && out_last_slice && base_points == PAIR_BASE && single_points == 3);

endmodule

bind gmd_cand_gen gmd_cand_gen_chk u_cand_gen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (rot.valid),
    .in_rot        (rot.rot),
    .in_tag        (rot.tag),
    .out_valid     (cand.valid),
    .out_rot       (cand.rot),
    .out_tag       (cand.tag),
    .out_cand_valid(cand.cand_valid),
    .out_cand      (cand.cand),
    .out_slice     (cand.slice),
    .out_last_slice(cand.last_slice),
    .out_cand2     (cand.cand2)
);
