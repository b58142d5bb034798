// Partition minima, slice order, record timing and lane invariants of gmd_min_tracker.
module gmd_min_tracker_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 8,
    parameter  int unsigned LATENCY     = 9,
    parameter  int unsigned MIN_STAGE   = 3,
    parameter  int unsigned LLR_STAGE   = 8,
    localparam int unsigned LANES       = NUM_STREAMS / 2,
    localparam int unsigned SLOTS       = 6,
    localparam int unsigned SOFT_SLOTS  = 2 * SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [1:0] in_rot,
    input logic in_last_rot,
    input logic [QAM_W-1:0] in_qam,
    input logic in_ill,
    input vec_tag_t in_tag,
    input logic [MAX_CANDS-1:0] in_cand_valid,
    input point_t [MAX_CANDS-1:0] in_cand,
    input aug_metric_t [MAX_CANDS-1:0] in_metric,  // D', which is D without priors
    input logic [LAYERS-1:0][LAYER_IDX_W-1:0] in_perm,
    input logic [SLICE_W-1:0] in_slice,
    input logic in_last_slice,
    input logic [QAM_W-1:0] in_qam2,
    input slot_prior_t in_prior2,
    input point_t [MAX_CANDS-1:0] in_cand2,
    input logic [SOFT_SLOTS-1:0] min_found[2],  // rotation so far, MIN_STAGE cycles in
    input aug_metric_t min_value[SOFT_SLOTS][2],
    input logic [SOFT_SLOTS-1:0][LLR_W-1:0] rot_llr,  // LLR_STAGE cycles in
    input logic [1:0] queue_count,
    input logic queue_push,
    input logic queue_pop,
    input logic out_valid,
    input logic out_half,
    input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] out_llr,
    input logic out_ill,
    input vec_tag_t out_tag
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
  localparam logic [LLR_W-1:0] LLR_MIN_CODE = {1'b1, {(LLR_W - 1) {1'b0}}};

  function automatic logic [1:0] axis_bits(input logic [QAM_W-1:0] code);
    return (code >= QAM_W'(1) && code <= QAM_W'(3)) ? code[1:0] : 2'd0;
  endfunction

  // Gray label bits of a point, I axis MSB first, then Q
  function automatic logic [SLOTS-1:0] label_bits(input point_t point, input logic [1:0] bits);
    int index_i;
    int index_q;
    int label_i;
    int label_q;
    logic [SLOTS-1:0] out;
    index_i = (int'(point.i) + (1 << bits) - 1) / 2;
    index_q = (int'(point.q) + (1 << bits) - 1) / 2;
    label_i = index_i ^ (index_i >> 1);
    label_q = index_q ^ (index_q >> 1);
    out = '0;
    for (int b = 0; b < int'(bits); b++) begin
      out[b]            = 1'((label_i >> (int'(bits) - 1 - b)) & 1);
      out[int'(bits)+b] = 1'((label_q >> (int'(bits) - 1 - b)) & 1);
    end
    return out;
  endfunction

  // Bits of the first candidate with the smallest D
  function automatic logic [SLOTS-1:0] hard_bits(
      input logic [MAX_CANDS-1:0] valid, input point_t [MAX_CANDS-1:0] cand,
      input aug_metric_t [MAX_CANDS-1:0] metric, input logic [1:0] bits);
    int best;
    best = -1;
    for (int k = 0; k < MAX_CANDS; k++) begin
      if (valid[k] && (best < 0 || metric[k] < metric[best])) best = k;
    end
    return (best < 0) ? '0 : label_bits(cand[best], bits);
  endfunction

  function automatic aug_metric_t global_min(input logic [MAX_CANDS-1:0] valid,
                                             input aug_metric_t [MAX_CANDS-1:0] metric);
    aug_metric_t best;
    logic    any;
    best = '0;
    any  = 1'b0;
    for (int k = 0; k < MAX_CANDS; k++) begin
      if (valid[k] && (!any || metric[k] < best)) begin
        best = metric[k];
        any  = 1'b1;
      end
    end
    return best;
  endfunction

  function automatic logic any_outside(
      input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr, input logic half,
      input logic [MAX_STREAMS-1:0][QAM_W-1:0] qam, input logic [STREAM_CNT_W-1:0] num_streams);
    for (int l = 0; l < LANES; l++) begin
      int stream;
      int live;
      stream = l + (half ? LANES : 0);
      live = (stream < int'(num_streams) && stream < ROTATIONS) ? 2 * int'(axis_bits(qam[stream])) :
          0;
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (j >= live && llr[l][j] != '0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic any_min_code(input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr);
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (llr[l][j] == LLR_MIN_CODE) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic        [   COUNT_W-1:0] since_reset;
  logic        [           1:0] next_rot;
  logic                         vector_ill;
  logic                         in_pair;
  logic                         rot_end;
  logic                         vector_end;
  logic                         vector_open;
  logic                         open_pair;
  logic        [ ROTATIONS-1:0] soft_seen;
  logic        [ ROTATIONS-1:0] soft_now;
  logic                         rot_any;
  logic        [SOFT_SLOTS-1:0] in_hard;
  aug_metric_t                  in_best;
  logic                         in_any;
  logic        [SOFT_SLOTS-1:0] rot_hard;
  aug_metric_t                  rot_best;
  logic                         rot_taken;
  logic                         acc_any;
  logic        [SOFT_SLOTS-1:0] acc_hard;
  aug_metric_t                  acc_best;
  logic        [SOFT_SLOTS-1:0] hard_q           [          1:MIN_STAGE];
  aug_metric_t                  best_q           [          1:MIN_STAGE];
  logic        [SOFT_SLOTS-1:0] found_q          [MIN_STAGE+1:LLR_STAGE] [2];
  logic                         one_side_ok;
  logic                         record_ill;
  logic                         hard_side_ok;
  logic                         second_one_sided;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  assign in_pair    = in_tag.pair;
  assign rot_end    = in_valid && (!in_pair || in_last_slice);
  assign vector_end = rot_end && in_last_rot;

  // RECORD STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_rot    <= '0;
      vector_ill  <= 1'b0;
      vector_open <= 1'b0;
      open_pair   <= 1'b0;
      soft_seen   <= '0;
    end else begin
      if (rot_end) next_rot <= in_last_rot ? 2'd0 : in_rot + 2'd1;
      if (in_valid) begin
        vector_ill  <= vector_end ? 1'b0 : vector_ill | in_ill;
        vector_open <= !vector_end;
        open_pair   <= in_pair;
        soft_seen   <= vector_end ? '0 : soft_seen | soft_now;
      end
    end
  end

  assign record_ill = vector_ill | in_ill;

  always_comb begin
    soft_now = '0;
    if (in_pair) begin
      soft_now[in_perm[LAYERS-1]] = 1'b1;
      soft_now[in_perm[LAYERS-2]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) rot_any <= (in_pair && in_slice != '0 && rot_any) || in_cand_valid != '0;
  end

  // INPUT
  rotations_in_order :
  assert property (in_valid |-> in_rot == next_rot);
  fourth_rotation_is_last :
  assert property (in_valid && in_rot == 2'd3 |-> in_last_rot);
  candidates_packed :
  assert property (in_valid |-> (in_cand_valid & (in_cand_valid + 1'b1)) == '0);
  one_stream_candidates :
  assert property (in_valid && !in_pair |-> in_cand_valid != '0);

  // PAIR SLICES
  one_stream_form_fields :
  assert property (in_valid && !in_pair |-> in_slice == '0 && in_last_slice && in_qam2 == '0
      && in_prior2 == '0 && in_cand2 == '0);
  last_slice_is_fourth :
  assert property (in_valid && in_pair |-> in_last_slice == (in_slice == SLICE_W'(PAIR_SLICES - 1)));
  slices_consecutive :
  assert property (in_valid && in_pair && !in_last_slice |=> in_valid && in_pair
      && in_slice == $past(
      in_slice
  ) + 1'b1 && in_rot == $past(
      in_rot
  ));
  slice_0_starts_rotation :
  assert property (in_valid && in_pair && in_slice != '0 |-> $past(
      in_valid && in_tag.pair && !in_last_slice
  ));
  pair_rotation_has_candidates :
  assert property (in_valid && in_pair && in_last_slice |-> in_cand_valid != '0 || (in_slice != '0 && rot_any));
  pair_rotations_bound :
  assert property (in_valid && in_pair |-> in_rot < 2'(PAIR_ROTATIONS));
  second_pair_rotation_is_last :
  assert property (in_valid && in_pair && in_rot == 2'(PAIR_ROTATIONS - 1) |-> in_last_rot);
  form_kept_in_vector :
  assert property (in_valid && vector_open |-> in_pair == open_pair);
  soft_streams_used :
  assert property (in_valid && in_pair |-> in_perm[LAYERS-1] != in_perm[LAYERS-2]
      && STREAM_CNT_W'(in_perm[LAYERS-1]) < in_tag.num_streams
      && STREAM_CNT_W'(in_perm[LAYERS-2]) < in_tag.num_streams);

  // Every stream of a pair record is soft in one of the vector's rotations.
  pair_record_complete :
  assert property (vector_end && in_pair |-> ((soft_seen | soft_now)
      | ~ROTATIONS'((1 << in_tag.num_streams) - 1)) == '1);

  // HARD DECISION SIDE
  // The hard decision of a pair rotation is its first pair with the smallest D' over all slices.
  assign in_any = in_cand_valid != '0;
  assign in_best = global_min(in_cand_valid, in_metric);
  assign in_hard = {
    hard_bits(in_cand_valid, in_cand2, in_metric, axis_bits(in_qam2)),
    hard_bits(in_cand_valid, in_cand, in_metric, axis_bits(in_qam))
  };
  assign rot_taken = !(in_pair && in_slice != '0 && acc_any) || (in_any && in_best < acc_best);
  assign rot_best = rot_taken ? in_best : acc_best;
  assign rot_hard = rot_taken ? in_hard : acc_hard;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      acc_any  <= (in_pair && in_slice != '0 && acc_any) || in_any;
      acc_best <= rot_best;
      acc_hard <= rot_hard;
    end
  end

  always_ff @(posedge clk) begin
    hard_q[1] <= rot_hard;
    best_q[1] <= rot_best;
    for (int stage = 2; stage <= MIN_STAGE; stage++) begin
      hard_q[stage] <= hard_q[stage-1];
      best_q[stage] <= best_q[stage-1];
    end
  end

  // The minimum on the hard decision's side of every bit with both sides filled
  always_comb begin
    hard_side_ok = 1'b1;
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      if (min_found[0][j] && min_found[1][j]
          && min_value[j][hard_q[MIN_STAGE][j]] != best_q[MIN_STAGE]) begin
        hard_side_ok = 1'b0;
      end
    end
  end

  hard_side_holds_global_min :
  assert property (since_reset >= COUNT_W'(MIN_STAGE) && $past(
      in_valid, MIN_STAGE
  ) |-> hard_side_ok);

  // PARTITION MINIMA
  // Every one of the 24 minima is rebuilt from the candidates: slot j of layer 3 while j < 2 c_b,
  // slot j of layer 2 while j < 2 c_a, over all slices of a pair rotation.
  typedef logic [1:0][SOFT_SLOTS-1:0] side_found_t;
  typedef aug_metric_t [1:0][SOFT_SLOTS-1:0] side_value_t;

  side_found_t part_found_new;
  side_value_t part_value_new;
  side_found_t part_found_acc;
  side_value_t part_value_acc;
  side_found_t part_found_q   [1:MIN_STAGE];
  side_value_t part_value_q   [1:MIN_STAGE];
  logic        partition_ok;

  always_comb begin
    logic                  carry;
    logic [SOFT_SLOTS-1:0] bits;
    logic [SOFT_SLOTS-1:0] live;
    carry = in_pair && in_slice != '0;
    part_found_new = carry ? part_found_acc : '0;
    part_value_new = part_value_acc;
    for (int j = 0; j < SLOTS; j++) begin
      live[j]       = j < 2 * int'(axis_bits(in_qam));
      live[SLOTS+j] = j < 2 * int'(axis_bits(in_qam2));
    end
    for (int k = 0; k < MAX_CANDS; k++) begin
      bits = {
        label_bits(in_cand2[k], axis_bits(in_qam2)), label_bits(in_cand[k], axis_bits(in_qam))
      };
      for (int j = 0; j < SOFT_SLOTS; j++) begin
        if (in_cand_valid[k] && live[j] && (!part_found_new[bits[j]][j] || $signed(
                in_metric[k]
            ) < $signed(
                part_value_new[bits[j]][j]
            ))) begin
          part_found_new[bits[j]][j] = 1'b1;
          part_value_new[bits[j]][j] = in_metric[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      part_found_acc <= part_found_new;
      part_value_acc <= part_value_new;
    end
    part_found_q[1] <= part_found_new;
    part_value_q[1] <= part_value_new;
    for (int stage = 2; stage <= MIN_STAGE; stage++) begin
      part_found_q[stage] <= part_found_q[stage-1];
      part_value_q[stage] <= part_value_q[stage-1];
    end
  end

  always_comb begin
    partition_ok = 1'b1;
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      for (int p = 0; p < 2; p++) begin
        if (min_found[p][j] != part_found_q[MIN_STAGE][p][j]) partition_ok = 1'b0;
        if (part_found_q[MIN_STAGE][p][j] && min_value[j][p] != part_value_q[MIN_STAGE][p][j]) begin
          partition_ok = 1'b0;
        end
      end
    end
  end

  partition_minima :
  assert property (since_reset >= COUNT_W'(MIN_STAGE) && $past(
      in_valid, MIN_STAGE
  ) |-> partition_ok);

  // ONE-SIDED BITS
  // A bit with candidates on one side only gets the full-scale LLR of that side, whatever its
  // prior, and a slot with none gets zero.
  always_ff @(posedge clk) begin
    found_q[MIN_STAGE+1] <= min_found;
    for (int stage = MIN_STAGE + 2; stage <= LLR_STAGE; stage++) found_q[stage] <= found_q[stage-1];
  end

  always_comb begin
    one_side_ok = 1'b1;
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      case ({
        found_q[LLR_STAGE][1][j], found_q[LLR_STAGE][0][j]
      })
        2'b01:   if (rot_llr[j] != LLR_W'(127)) one_side_ok = 1'b0;
        2'b10:   if (rot_llr[j] != LLR_W'(-127)) one_side_ok = 1'b0;
        2'b00:   if (rot_llr[j] != '0) one_side_ok = 1'b0;
        default: ;
      endcase
    end
  end

  one_sided_full_scale :
  assert property (since_reset >= COUNT_W'(LLR_STAGE) && $past(
      in_valid, LLR_STAGE
  ) |-> one_side_ok);

  // RECORD ASSEMBLY
  // Stream r of a one-stream vector takes rotation r's LLRs. A stream of a pair vector takes them
  // from the first rotation that has it in layer 3 or 2. Streams past the packet's count are zero.
  localparam int unsigned EXPECT_DEPTH = 4;

  typedef logic [SLOTS-1:0][LLR_W-1:0] stream_llr_t;
  typedef stream_llr_t [ROTATIONS-1:0] expect_t;

  logic    [  LLR_STAGE:1]                              end_q;
  logic    [  LLR_STAGE:1]                              end_pair_q;
  logic    [  LLR_STAGE:1]                              end_last_q;
  logic    [  LLR_STAGE:1][             1:0]            end_rot_q;
  logic    [  LLR_STAGE:1][ LAYER_IDX_W-1:0]            end_stream3_q;
  logic    [  LLR_STAGE:1][ LAYER_IDX_W-1:0]            end_stream2_q;
  logic    [  LLR_STAGE:1][STREAM_CNT_W-1:0]            end_streams_q;
  expect_t                                              build_llr;
  logic    [ROTATIONS-1:0]                              build_done;
  expect_t                                              next_llr;
  logic    [ROTATIONS-1:0]                              next_done;
  expect_t                                              expect_q      [EXPECT_DEPTH];
  logic    [          2:0]                              expect_count;
  logic    [          1:0]                              expect_head;
  logic                                                 expect_push;
  logic                                                 expect_pop;
  logic    [    LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] expect_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= '0;
    end else begin
      end_q <= {end_q[LLR_STAGE-1:1], rot_end};
    end
    end_pair_q    <= {end_pair_q[LLR_STAGE-1:1], in_pair};
    end_last_q    <= {end_last_q[LLR_STAGE-1:1], in_last_rot};
    end_rot_q     <= {end_rot_q[LLR_STAGE-1:1], in_rot};
    end_stream3_q <= {end_stream3_q[LLR_STAGE-1:1], in_perm[LAYERS-1]};
    end_stream2_q <= {end_stream2_q[LLR_STAGE-1:1], in_perm[LAYERS-2]};
    end_streams_q <= {end_streams_q[LLR_STAGE-1:1], in_tag.num_streams};
  end

  always_comb begin
    next_llr  = build_llr;
    next_done = build_done;
    if (!end_pair_q[LLR_STAGE]) begin
      next_llr[end_rot_q[LLR_STAGE]]  = rot_llr[SLOTS-1:0];
      next_done[end_rot_q[LLR_STAGE]] = 1'b1;
    end else begin
      if (!next_done[end_stream3_q[LLR_STAGE]]) begin
        next_llr[end_stream3_q[LLR_STAGE]]  = rot_llr[SLOTS-1:0];
        next_done[end_stream3_q[LLR_STAGE]] = 1'b1;
      end
      if (!next_done[end_stream2_q[LLR_STAGE]]) begin
        next_llr[end_stream2_q[LLR_STAGE]]  = rot_llr[SOFT_SLOTS-1:SLOTS];
        next_done[end_stream2_q[LLR_STAGE]] = 1'b1;
      end
    end
    for (int stream = 0; stream < ROTATIONS; stream++) begin
      if (stream >= int'(end_streams_q[LLR_STAGE])) next_llr[stream] = '0;
    end
  end

  assign expect_push = end_q[LLR_STAGE] && end_last_q[LLR_STAGE];
  assign expect_pop  = out_valid && out_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_done   <= '0;
      expect_count <= '0;
      expect_head  <= '0;
    end else begin
      if (end_q[LLR_STAGE]) build_done <= end_last_q[LLR_STAGE] ? '0 : next_done;
      expect_count <= expect_count + 3'(expect_push) - 3'(expect_pop);
      if (expect_pop) expect_head <= expect_head + 1'b1;
    end
    if (end_q[LLR_STAGE]) build_llr <= next_llr;
    if (expect_push) expect_q[expect_head+expect_count[1:0]] <= next_llr;
  end

  always_comb begin
    expect_half = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int stream;
      stream = lane + (out_half ? LANES : 0);
      for (int j = 0; j < SLOTS; j++) begin
        if (stream < ROTATIONS) expect_half[lane][j] = expect_q[expect_head][stream][j];
      end
    end
  end

  expected_records_bound :
  assert property (expect_count <= 3'(EXPECT_DEPTH) && !(expect_pop && expect_count == '0));
  record_llrs_placed :
  assert property (out_valid |-> expect_count != '0 && out_llr == expect_half);

  // RECORD QUEUE
  // Two halves leave per record, so at most one record may wait behind the one leaving.
  queue_never_overflows :
  assert property (queue_push |-> queue_count < 2'd2 || queue_pop);
  queue_count_bound :
  assert property (queue_count <= 2'd2);

  // LATENCY
  // A record that finds the queue empty leaves LATENCY cycles after its last rotation.
  half_0_delay :
  assert property (since_reset == COUNT_W'(LATENCY) && $past(
      vector_end, LATENCY
  ) && $past(
      queue_count == '0
  ) |-> out_valid && !out_half);
  no_record_from_nothing :
  assert property (out_valid |-> $past(queue_count != '0 || queue_push));
  half_1_follows :
  assert property (out_valid && !out_half |=> out_valid && out_half);
  half_1_after_half_0 :
  assert property (out_valid && out_half |-> $past(out_valid && !out_half));
  record_sideband :
  assert property (since_reset == COUNT_W'(LATENCY) && $past(
      vector_end, LATENCY
  ) && $past(
      queue_count == '0
  ) |-> out_tag == $past(
      in_tag, LATENCY
  ) && out_ill == $past(
      record_ill, LATENCY
  ));
  halves_agree :
  assert property (out_valid && out_half |-> $stable(out_tag) && $stable(out_ill));

  // LANES
  silent_lanes_zero :
  assert property (out_valid |-> !any_outside(out_llr, out_half, out_tag.qam, out_tag.num_streams));
  symmetric_saturation :
  assert property (out_valid |-> !any_min_code(out_llr));

  // PAIR COVERAGE
  always_comb begin
    second_one_sided = 1'b0;
    for (int j = SLOTS; j < SOFT_SLOTS; j++) begin
      if (found_q[LLR_STAGE][0][j] != found_q[LLR_STAGE][1][j]) second_one_sided = 1'b1;
    end
  end

  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(2));
  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(3));
  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(4));
  cover property (rot_end && in_pair && in_prior2 != '0);
  cover property (rot_end && in_pair && in_slice != '0 && in_any && in_best < acc_best && acc_any);
  cover property (since_reset >= COUNT_W'(LLR_STAGE) && $past(
      in_valid && in_tag.pair, LLR_STAGE
  ) && second_one_sided);
  cover property (vector_end && in_pair ##1 in_valid && in_pair && in_slice == '0);
  cover property (in_valid && !vector_open && in_pair != open_pair);

endmodule

bind gmd_min_tracker gmd_min_tracker_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .LATENCY    (LLR_STAGE + 1),
    .MIN_STAGE  (MIN_STAGE),
    .LLR_STAGE  (LLR_STAGE)
) u_min_tracker_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (metric.valid),
    .in_rot       (metric.rot),
    .in_last_rot  (metric.last_rot),
    .in_qam       (metric.qam),
    .in_ill       (metric.ill),
    .in_tag       (metric.tag),
    .in_cand_valid(metric.cand_valid),
    .in_cand      (metric.cand),
    .in_metric    (metric.metric),
    .in_perm      (metric.perm),
    .in_slice     (metric.slice),
    .in_last_slice(metric.last_slice),
    .in_qam2      (metric.qam2),
    .in_prior2    (metric.prior2),
    .in_cand2     (metric.cand2),
    .min_found    (rot_found),
    .min_value    (rot_min),
    .rot_llr      (slot_llr),
    .queue_count  (queue_count_q),
    .queue_push   (record_push),
    .queue_pop    (record_pop),
    .out_valid    (llr.valid),
    .out_half     (llr.half),
    .out_llr      (llr.llr),
    .out_ill      (llr.ill),
    .out_tag      (llr.tag)
);
