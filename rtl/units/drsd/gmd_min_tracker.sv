// Minimum tracker: partition minima, LLRs and the record halves of a DRSD vector in either form.
module gmd_min_tracker
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 8,
    localparam int unsigned LANES       = NUM_STREAMS / 2
) (
    input logic             clk,
    input logic             rst_n,
          gmd_metric_if.dst metric,
          gmd_llr_if.src    llr
);

  localparam int unsigned SLOTS = 6;  // 2c bits at 64-QAM
  localparam int unsigned SOFT_SLOTS = 2 * SLOTS;  // layer 3, then layer 2 in pair mode
  localparam int unsigned TREE_LATENCY = 2;
  localparam int unsigned MIN_STAGE = 1 + TREE_LATENCY;
  localparam int unsigned LLR_STAGE = MIN_STAGE + 5;
  localparam int unsigned WEIGHT_W = FMANT_W + LLR_SCALE_W;
  localparam int unsigned WEIGHT_HALF = WEIGHT_W / 2;
  localparam int unsigned DIFF_W = DP_W + 1;
  localparam int unsigned PART_W = DIFF_W + WEIGHT_HALF + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + WEIGHT_W;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned SHIFT_BASE = 42;  // rnd by 43 - x, less one guard bit
  localparam int unsigned GUARD_W = LLR_W + 2;  // L_D to +-256
  localparam int unsigned BIAS_W = LLR_W + 2;  // 1 - 2 L_A
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = 2;
  localparam logic signed [LLR_W-1:0] LLR_MAX = LLR_W'((1 << (LLR_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] GUARD_TOP = PRODUCT_W'((1 << (GUARD_W - 1)) - 1);

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [GUARD_W-1:0] guard_t;
  typedef logic signed [BIAS_W-1:0] bias_t;
  typedef llr_t [SLOTS-1:0] rot_llr_t;
  typedef llr_t [SOFT_SLOTS-1:0] slot_llr_t;
  typedef logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] half_t;

  typedef struct packed {
    rot_llr_t [ROTATIONS-1:0] llr;  // zero for streams outside the record
    logic                     ill;
    vec_tag_t                 tag;
  } record_t;

  typedef struct packed {
    logic [1:0]                         rot;
    logic                               last_rot;
    logic                               ill;
    vec_tag_t                           tag;
    logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm;
    logic [SLICE_W-1:0]                 slice;
    logic                               last_slice;
  } side_t;

  typedef struct packed {
    logic        found;
    aug_metric_t value;
  } partition_t;

  // Gray label bits of a point in record order, I axis MSB first, then Q
  function automatic logic [SLOTS-1:0] point_bits(input point_t point, input logic [1:0] bits);
    logic [2:0] index_i;
    logic [2:0] index_q;
    logic [2:0] label_i;
    logic [2:0] label_q;
    logic [SLOTS-1:0] out;
    index_i = 3'((4'(point.i) + ((4'd1 << bits) - 4'd1)) >> 1);
    index_q = 3'((4'(point.q) + ((4'd1 << bits) - 4'd1)) >> 1);
    label_i = index_i ^ (index_i >> 1);
    label_q = index_q ^ (index_q >> 1);
    case (bits)
      2'd1: out = {4'b0, label_q[0], label_i[0]};
      2'd2: out = {2'b0, label_q[0], label_q[1], label_i[0], label_i[1]};
      2'd3: out = {label_q[0], label_q[1], label_q[2], label_i[0], label_i[1], label_i[2]};
      default: out = '0;
    endcase
    return out;
  endfunction

  function automatic half_t half_of(input rot_llr_t [ROTATIONS-1:0] stream_llr, input logic half);
    half_t out;
    out = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < ROTATIONS; s++) begin
        if (s == l + (half ? LANES : 0)) begin
          for (int j = 0; j < SLOTS; j++) out[l][j] = stream_llr[s][j];
        end
      end
    end
    return out;
  endfunction

  function automatic guard_t saturate_guard(input logic signed [PRODUCT_W-1:0] value);
    if (value > GUARD_TOP) return guard_t'(GUARD_TOP);
    if (value < -GUARD_TOP - 1) return guard_t'(-GUARD_TOP - 1);
    return guard_t'(value);
  endfunction

  // Ties keep the earlier slice, as the trees keep the earlier candidate.
  function automatic partition_t merge(input partition_t earlier, input partition_t later);
    if (!later.found) return earlier;
    if (!earlier.found) return later;
    return (later.value < earlier.value) ? later : earlier;
  endfunction

  logic [LLR_STAGE:1] valid_q;
  side_t side_q[1:LLR_STAGE];
  logic [MAX_CANDS-1:0] cand_valid_q;
  point_t [MAX_CANDS-1:0] cand_q;
  aug_metric_t [MAX_CANDS-1:0] metric_q;
  point_t [MAX_CANDS-1:0] cand2_q;
  slot_prior_t prior_q;
  slot_prior_t prior2_q;
  logic [QAM_W-1:0] qam_q;
  logic [QAM_W-1:0] qam2_q;
  ufloat_t lambda_inv_q;

  logic [1:0] axis_bits;
  logic [1:0] axis_bits2;
  logic [SOFT_SLOTS-1:0] cand_bits[MAX_CANDS];
  logic [MAX_CANDS-1:0] member[SOFT_SLOTS][2];
  logic [SOFT_SLOTS-1:0] found[2];
  aug_metric_t part_min[SOFT_SLOTS][2];
  partition_t slice_part[SOFT_SLOTS][2];
  partition_t rot_part[SOFT_SLOTS][2];
  partition_t held_part[SOFT_SLOTS][2];
  logic [SOFT_SLOTS-1:0] rot_found[2];
  aug_metric_t rot_min[SOFT_SLOTS][2];

  logic [WEIGHT_W-1:0] weight_q[2:MIN_STAGE+1];
  logic [SHIFT_W-1:0] shift_q[2:MIN_STAGE+3];
  logic [SOFT_SLOTS-1:0] found_q[MIN_STAGE+1:LLR_STAGE-1][2];
  logic signed [DIFF_W-1:0] diff[SOFT_SLOTS];
  logic signed [PART_W-1:0] part_lo[SOFT_SLOTS];
  logic signed [PART_W-1:0] part_hi[SOFT_SLOTS];
  logic signed [PRODUCT_W-1:0] product[SOFT_SLOTS];
  guard_t guarded[SOFT_SLOTS];
  bias_t [SOFT_SLOTS-1:0] bias_q[2:LLR_STAGE-1];
  slot_llr_t slot_llr;
  rot_llr_t rot_llr;
  rot_llr_t rot_llr2;
  logic rot_done;

  rot_llr_t rec_llr[ROTATIONS];
  logic [ROTATIONS-1:0] rec_written;  // by stream
  logic rec_ill;
  record_t record_in;
  record_t record_out;
  logic record_push;
  logic record_pop;
  record_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_head_q;
  logic queue_tail;
  logic queue_half_q;  // half that the head sends next
  logic out_valid_q;
  logic out_half_q;
  half_t out_llr_q;
  logic out_ill_q;
  vec_tag_t out_tag_q;

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LLR_STAGE-1:1], metric.valid};
  end

  // INPUT STAGE
  always_ff @(posedge clk) begin
    side_q[1].rot        <= metric.rot;
    side_q[1].last_rot   <= metric.last_rot;
    side_q[1].ill        <= metric.ill;
    side_q[1].tag        <= metric.tag;
    side_q[1].perm       <= metric.perm;
    side_q[1].slice      <= metric.slice;
    side_q[1].last_slice <= metric.last_slice;
    cand_valid_q         <= metric.cand_valid;
    cand_q               <= metric.cand;
    cand2_q              <= metric.cand2;
    metric_q             <= metric.metric;
    prior_q              <= metric.prior;
    prior2_q             <= metric.prior2;
    qam_q                <= metric.qam;
    qam2_q               <= metric.qam2;
    lambda_inv_q         <= metric.lambda_inv;
    for (int stage = 2; stage <= LLR_STAGE; stage++) side_q[stage] <= side_q[stage-1];
  end

  // PARTITIONS
  // Codes other than QPSK, 16-QAM and 64-QAM leave every partition empty, so the stream's
  // lanes come out zero.
  // The second soft stream's code is zero outside pair mode, which empties its slots.
  assign axis_bits  = (qam_q >= QAM_W'(1) && qam_q <= QAM_W'(3)) ? qam_q[1:0] : 2'd0;
  assign axis_bits2 = (qam2_q >= QAM_W'(1) && qam2_q <= QAM_W'(3)) ? qam2_q[1:0] : 2'd0;

  always_comb begin
    for (int k = 0; k < MAX_CANDS; k++) begin
      cand_bits[k] = {point_bits(cand2_q[k], axis_bits2), point_bits(cand_q[k], axis_bits)};
    end
    for (int j = 0; j < SLOTS; j++) begin
      for (int k = 0; k < MAX_CANDS; k++) begin
        member[j][0][k] = cand_valid_q[k] && j < 2 * int'(axis_bits) && !cand_bits[k][j];
        member[j][1][k] = cand_valid_q[k] && j < 2 * int'(axis_bits) && cand_bits[k][j];
        member[SLOTS+j][0][k] = cand_valid_q[k] && j < 2 * int'(axis_bits2)
            && !cand_bits[k][SLOTS+j];
        member[SLOTS+j][1][k] = cand_valid_q[k] && j < 2 * int'(axis_bits2)
            && cand_bits[k][SLOTS+j];
      end
    end
  end

  // MINIMA
  for (genvar j = 0; j < SOFT_SLOTS; j++) begin : g_slot
    for (genvar p = 0; p < 2; p++) begin : g_side
      gmd_min_tracker_tree u_tree (
          .clk      (clk),
          .in_member(member[j][p]),
          .in_metric(metric_q),
          .out_found(found[p][j]),
          .out_min  (part_min[j][p])
      );
    end
  end

  // SLICE MERGE
  // A pair rotation spans PAIR_SLICES cycles. Each slice's minima are merged with those of the
  // earlier slices in front of the difference stage, so the last slice leaves at the latency of
  // a one-stream rotation.
  always_comb begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      for (int p = 0; p < 2; p++) begin
        slice_part[j][p].found = found[p][j];
        slice_part[j][p].value = part_min[j][p];
        if (side_q[MIN_STAGE].tag.pair && side_q[MIN_STAGE].slice != '0) begin
          rot_part[j][p] = merge(held_part[j][p], slice_part[j][p]);
        end else begin
          rot_part[j][p] = slice_part[j][p];
        end
        rot_found[p][j] = rot_part[j][p].found;
        rot_min[j][p]   = rot_part[j][p].value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[MIN_STAGE]) held_part <= rot_part;
  end

  // LLR WEIGHT
  // m_lambda ls, formed while the trees run.
  always_ff @(posedge clk) begin
    weight_q[2] <= WEIGHT_W'(lambda_inv_q.mant) * WEIGHT_W'(side_q[1].tag.llr_scale);
    shift_q[2]  <= SHIFT_W'(SHIFT_BASE) - SHIFT_W'(lambda_inv_q.exp);
    for (int stage = 3; stage <= MIN_STAGE + 1; stage++) weight_q[stage] <= weight_q[stage-1];
    for (int stage = 3; stage <= MIN_STAGE + 3; stage++) shift_q[stage] <= shift_q[stage-1];
  end

  // PRIOR BIAS
  // Subtracting L_A from the rounded L_D is folded into the rounding: floor((q + 1) / 2) - L_A
  // equals floor((q + 1 - 2 L_A) / 2), so the last stage keeps its single add.
  always_ff @(posedge clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      bias_q[2][j]       <= bias_t'(1) - (bias_t'($signed(prior_q[j])) <<< 1);
      bias_q[2][SLOTS+j] <= bias_t'(1) - (bias_t'($signed(prior2_q[j])) <<< 1);
    end
    for (int stage = 3; stage <= LLR_STAGE - 1; stage++) bias_q[stage] <= bias_q[stage-1];
  end

  // DIFFERENCE
  always_ff @(posedge clk) begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      diff[j] <= DIFF_W'(rot_min[j][1]) - DIFF_W'(rot_min[j][0]);
    end
    found_q[MIN_STAGE+1] <= rot_found;
    for (int stage = MIN_STAGE + 2; stage <= LLR_STAGE - 1; stage++) begin
      found_q[stage] <= found_q[stage-1];
    end
  end

  // PRODUCT
  // The 41 x 24 product is split into two 41 x 12 halves and summed in the next stage.
  always_ff @(posedge clk) begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      part_lo[j] <= diff[j] * $signed({1'b0, weight_q[MIN_STAGE+1][WEIGHT_HALF-1:0]});
      part_hi[j] <= diff[j] * $signed({1'b0, weight_q[MIN_STAGE+1][WEIGHT_W-1:WEIGHT_HALF]});
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      product[j] <= PRODUCT_W'(part_lo[j]) + (PRODUCT_W'(part_hi[j]) <<< WEIGHT_HALF);
    end
  end

  // SHIFT
  // The shift stops one bit short of the rounding point, and the result is held to a few bits
  // past the LLR range, which keeps the saturation decision exact.
  always_ff @(posedge clk) begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      guarded[j] <= saturate_guard(product[j] >>> shift_q[MIN_STAGE+3]);
    end
  end

  // ROUNDING, PRIOR AND SATURATION
  // The guard keeps L_D clamped to +-256 before L_A is taken off, as the arithmetic defines it.
  always_ff @(posedge clk) begin
    for (int j = 0; j < SOFT_SLOTS; j++) begin
      logic        [        1:0] sides;
      logic signed [GUARD_W+1:0] rounded;
      sides = {found_q[LLR_STAGE-1][1][j], found_q[LLR_STAGE-1][0][j]};
      rounded = ((GUARD_W + 2)'(guarded[j]) + (GUARD_W + 2)'($signed(bias_q[LLR_STAGE-1][j]))) >>>
          1;
      case (sides)
        2'b11: begin
          if (rounded > (GUARD_W + 2)'(LLR_MAX)) slot_llr[j] <= LLR_MAX;
          else if (rounded < -(GUARD_W + 2)'(LLR_MAX)) slot_llr[j] <= -LLR_MAX;
          else slot_llr[j] <= llr_t'(rounded);
        end
        2'b01:   slot_llr[j] <= LLR_MAX;
        2'b10:   slot_llr[j] <= -LLR_MAX;
        default: slot_llr[j] <= '0;
      endcase
    end
  end

  assign rot_llr = slot_llr[SLOTS-1:0];
  assign rot_llr2 = slot_llr[SOFT_SLOTS-1:SLOTS];
  assign rot_done = valid_q[LLR_STAGE]
      && (!side_q[LLR_STAGE].tag.pair || side_q[LLR_STAGE].last_slice);

  // RECORD
  // One-stream rotation r gives stream r. A pair rotation gives the streams of layers 3 and 2,
  // each only if no earlier rotation of the vector gave it already.
  always_comb begin
    logic [LAYER_IDX_W-1:0] stream3;
    logic [LAYER_IDX_W-1:0] stream2;
    stream3       = side_q[LLR_STAGE].perm[LAYERS-1];
    stream2       = side_q[LLR_STAGE].perm[LAYERS-2];
    record_in.llr = '0;
    record_in.ill = rec_ill | side_q[LLR_STAGE].ill;
    record_in.tag = side_q[LLR_STAGE].tag;
    for (int s = 0; s < ROTATIONS; s++) begin
      if (s < int'(side_q[LLR_STAGE].tag.num_streams)) begin
        if (!side_q[LLR_STAGE].tag.pair) begin
          if (side_q[LLR_STAGE].rot == 2'(s)) record_in.llr[s] = rot_llr;
          else if (rec_written[s]) record_in.llr[s] = rec_llr[s];
        end else begin
          if (rec_written[s]) record_in.llr[s] = rec_llr[s];
          else if (stream3 == 2'(s)) record_in.llr[s] = rot_llr;
          else if (stream2 == 2'(s)) record_in.llr[s] = rot_llr2;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [LAYER_IDX_W-1:0] stream3;
    logic [LAYER_IDX_W-1:0] stream2;
    stream3 = side_q[LLR_STAGE].perm[LAYERS-1];
    stream2 = side_q[LLR_STAGE].perm[LAYERS-2];
    if (rot_done && !side_q[LLR_STAGE].last_rot) begin
      if (!side_q[LLR_STAGE].tag.pair) begin
        rec_llr[side_q[LLR_STAGE].rot] <= rot_llr;
      end else begin
        if (!rec_written[stream3]) rec_llr[stream3] <= rot_llr;
        if (!rec_written[stream2]) rec_llr[stream2] <= rot_llr2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_written <= '0;
      rec_ill     <= 1'b0;
    end else if (rot_done) begin
      if (side_q[LLR_STAGE].last_rot) begin
        rec_written <= '0;
        rec_ill     <= 1'b0;
      end else begin
        if (!side_q[LLR_STAGE].tag.pair) begin
          rec_written[side_q[LLR_STAGE].rot] <= 1'b1;
        end else begin
          rec_written[side_q[LLR_STAGE].perm[LAYERS-1]] <= 1'b1;
          rec_written[side_q[LLR_STAGE].perm[LAYERS-2]] <= 1'b1;
        end
        rec_ill <= rec_ill | side_q[LLR_STAGE].ill;
      end
    end
  end

  // RECORD QUEUE
  // A 4-stream vector followed by a 1-stream vector finishes two records in consecutive
  // cycles, so a second record waits here while the first one leaves.
  assign record_push = rot_done && side_q[LLR_STAGE].last_rot;
  assign record_pop  = queue_count_q != '0 && queue_half_q;
  assign queue_tail  = queue_head_q ^ queue_count_q[0];

  always_ff @(posedge clk) begin
    if (record_push) queue_q[queue_tail] <= record_in;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= 1'b0;
      queue_half_q  <= 1'b0;
    end else begin
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(record_push) - QUEUE_COUNT_W'(record_pop);
      if (record_pop) queue_head_q <= !queue_head_q;
      if (queue_count_q != '0 || record_push) queue_half_q <= !queue_half_q;
    end
  end

  // OUTPUT HALVES
  // An empty queue passes the arriving record straight to half 0.
  assign record_out = (queue_count_q == '0) ? record_in : queue_q[queue_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_half_q  <= 1'b0;
    end else begin
      out_valid_q <= queue_count_q != '0 || record_push;
      out_half_q  <= queue_half_q;
    end
  end

  always_ff @(posedge clk) begin
    out_llr_q <= half_of(record_out.llr, queue_half_q);
    out_ill_q <= record_out.ill;
    out_tag_q <= record_out.tag;
  end

  assign llr.valid = out_valid_q;
  assign llr.half  = out_half_q;
  assign llr.llr   = out_llr_q;
  assign llr.ill   = out_ill_q;
  assign llr.tag   = out_tag_q;

endmodule
