// Legal metric traffic into the original and the mutated minimum tracker, whose records must agree.
module gmd_min_tracker_legal
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LANES        = 4,   // NUM_STREAMS 8
    localparam int unsigned SOFT_SLOTS   = 12,  // both soft streams of a pair rotation
    localparam int unsigned SLOTS        = 6,   // LLRs of one soft stream
    localparam int unsigned RECORD_STAGE = 8    // LLR_STAGE of the tracker
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     metric_valid,
    input logic        [           1:0]                             metric_rot,
    input logic                                                     metric_last_rot,
    input logic        [     QAM_W-1:0]                             metric_qam,
    input ufloat_t                                                  metric_lambda_inv,
    input logic                                                     metric_ill,
    input vec_tag_t                                                 metric_tag,
    input slot_prior_t                                              metric_prior,
    input logic        [ MAX_CANDS-1:0]                             metric_cand_valid,
    input point_t      [ MAX_CANDS-1:0]                             metric_cand,
    input aug_metric_t [ MAX_CANDS-1:0]                             metric_metric,
    input logic        [    LAYERS-1:0][LAYER_IDX_W-1:0]            metric_perm,
    input logic        [   SLICE_W-1:0]                             metric_slice,
    input logic                                                     metric_last_slice,
    input logic        [     QAM_W-1:0]                             metric_qam2,
    input slot_prior_t                                              metric_prior2,
    input point_t      [ MAX_CANDS-1:0]                             metric_cand2,
    input logic        [SOFT_SLOTS-1:0][      LLR_W-1:0]            slot_llr,
    input logic        [ ROTATIONS-1:0][      SLOTS-1:0][LLR_W-1:0] rec_llr
);

  typedef logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] half_t;

  logic     gold_valid;
  logic     gold_half;
  half_t    gold_llr;
  logic     gold_ill;
  vec_tag_t gold_tag;
  logic     gate_valid;
  logic     gate_half;
  half_t    gate_llr;
  logic     gate_ill;
  vec_tag_t gate_tag;

  // ORIGINAL AND MUTANT
  // Both copies take their LLR register and the four streams of their record table from the
  // shared inputs slot_llr and rec_llr. equiv.py cuts them there once it has proved the logic in
  // front of these registers equal in both, so the trees, the multipliers and the table's data
  // stay out of the proof.
  gold u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .metric_valid     (metric_valid),
      .metric_rot       (metric_rot),
      .metric_last_rot  (metric_last_rot),
      .metric_qam       (metric_qam),
      .metric_lambda_inv(metric_lambda_inv),
      .metric_ill       (metric_ill),
      .metric_tag       (metric_tag),
      .metric_prior     (metric_prior),
      .metric_cand_valid(metric_cand_valid),
      .metric_cand      (metric_cand),
      .metric_metric    (metric_metric),
      .metric_perm      (metric_perm),
      .metric_slice     (metric_slice),
      .metric_last_slice(metric_last_slice),
      .metric_qam2      (metric_qam2),
      .metric_prior2    (metric_prior2),
      .metric_cand2     (metric_cand2),
      .slot_llr         (slot_llr),
      .rec_llr_0        (rec_llr[0]),
      .rec_llr_1        (rec_llr[1]),
      .rec_llr_2        (rec_llr[2]),
      .rec_llr_3        (rec_llr[3]),
      .llr_valid        (gold_valid),
      .llr_half         (gold_half),
      .llr_llr          (gold_llr),
      .llr_ill          (gold_ill),
      .llr_tag          (gold_tag)
  );

  gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .metric_valid     (metric_valid),
      .metric_rot       (metric_rot),
      .metric_last_rot  (metric_last_rot),
      .metric_qam       (metric_qam),
      .metric_lambda_inv(metric_lambda_inv),
      .metric_ill       (metric_ill),
      .metric_tag       (metric_tag),
      .metric_prior     (metric_prior),
      .metric_cand_valid(metric_cand_valid),
      .metric_cand      (metric_cand),
      .metric_metric    (metric_metric),
      .metric_perm      (metric_perm),
      .metric_slice     (metric_slice),
      .metric_last_slice(metric_last_slice),
      .metric_qam2      (metric_qam2),
      .metric_prior2    (metric_prior2),
      .metric_cand2     (metric_cand2),
      .slot_llr         (slot_llr),
      .rec_llr_0        (rec_llr[0]),
      .rec_llr_1        (rec_llr[1]),
      .rec_llr_2        (rec_llr[2]),
      .rec_llr_3        (rec_llr[3]),
      .llr_valid        (gate_valid),
      .llr_half         (gate_half),
      .llr_llr          (gate_llr),
      .llr_ill          (gate_ill),
      .llr_tag          (gate_tag)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // ROTATION RULES
  // A one-stream vector of N streams brings rotations 0 to N - 1 in order, and the last one
  // carries last_rot. A pair vector brings its one or two pair rotations in order, each as four
  // consecutive slices, and its soft streams are used streams. A vector keeps its form.
  logic                    pair;
  logic                    rot_end;
  logic [             1:0] next_rot;
  logic [     SLICE_W-1:0] next_slice;
  logic                    vector_open;
  logic                    open_pair;
  logic [STREAM_CNT_W-1:0] pair_rotations;

  assign pair = metric_tag.pair;
  assign rot_end = !pair || metric_last_slice;
  assign pair_rotations = (metric_tag.num_streams == STREAM_CNT_W'(2)) ? STREAM_CNT_W'(1) : STREAM_CNT_W'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_rot    <= '0;
      next_slice  <= '0;
      vector_open <= 1'b0;
      open_pair   <= 1'b0;
    end else if (metric_valid) begin
      if (rot_end) next_rot <= metric_last_rot ? 2'd0 : metric_rot + 2'd1;
      next_slice  <= (pair && !metric_last_slice) ? metric_slice + 1'b1 : '0;
      vector_open <= !(rot_end && metric_last_rot);
      open_pair   <= pair;
    end
  end

  always_comb begin
    if (rst_n && next_slice != '0) assume (metric_valid);
    if (rst_n && metric_valid) begin
      assume (metric_rot == next_rot);
      assume (metric_slice == next_slice);
      assume (metric_tag.num_streams <= STREAM_CNT_W'(ROTATIONS));
      if (vector_open) assume (pair == open_pair);
      if (!pair) begin
        assume (STREAM_CNT_W'(metric_rot) < metric_tag.num_streams);
        assume (metric_last_rot == (STREAM_CNT_W'(metric_rot) == metric_tag.num_streams - 1'b1));
        assume (metric_last_slice && metric_qam2 == '0 && metric_prior2 == '0 && metric_cand2 == '0);
      end else begin
        assume (metric_tag.num_streams >= STREAM_CNT_W'(2));
        assume (metric_last_rot == (STREAM_CNT_W'(metric_rot) == pair_rotations - 1'b1));
        assume (metric_last_slice == (metric_slice == SLICE_W'(PAIR_SLICES - 1)));
        assume (metric_perm[LAYERS-1] != metric_perm[LAYERS-2]);
        assume (STREAM_CNT_W'(metric_perm[LAYERS-1]) < metric_tag.num_streams);
        assume (STREAM_CNT_W'(metric_perm[LAYERS-2]) < metric_tag.num_streams);
      end
    end
  end

  // STREAM COUNT RULE
  // A vector keeps its stream count, because every rotation carries the vector's tag. The rule is
  // assumed on the rotations as they reach the record stage, RECORD_STAGE cycles after the input,
  // which allows every input sequence that keeps it. The delay line merges with the tracker's own
  // pipeline, so the solver relates the rule directly to the record table.
  logic [  RECORD_STAGE:1]                   late_valid;
  logic [  RECORD_STAGE:1]                   late_pair;
  logic [  RECORD_STAGE:1]                   late_last_slice;
  logic [  RECORD_STAGE:1]                   late_last_rot;
  logic [  RECORD_STAGE:1][STREAM_CNT_W-1:0] late_streams;
  logic                                      late_end;
  logic                                      record_open;
  logic [STREAM_CNT_W-1:0]                   record_streams;

  always_ff @(posedge clk) begin
    if (!rst_n) late_valid <= '0;
    else late_valid <= {late_valid[RECORD_STAGE-1:1], metric_valid};
  end

  always_ff @(posedge clk) begin
    late_pair       <= {late_pair[RECORD_STAGE-1:1], pair};
    late_last_slice <= {late_last_slice[RECORD_STAGE-1:1], metric_last_slice};
    late_last_rot   <= {late_last_rot[RECORD_STAGE-1:1], metric_last_rot};
    late_streams    <= {late_streams[RECORD_STAGE-1:1], metric_tag.num_streams};
  end

  assign late_end = (!late_pair[RECORD_STAGE] || late_last_slice[RECORD_STAGE])
      && late_last_rot[RECORD_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_open    <= 1'b0;
      record_streams <= '0;
    end else if (late_valid[RECORD_STAGE]) begin
      record_open    <= !late_end;
      record_streams <= late_streams[RECORD_STAGE];
    end
  end

  always_comb begin
    if (rst_n && late_valid[RECORD_STAGE] && record_open) begin
      assume (late_streams[RECORD_STAGE] == record_streams);
    end
  end

  // RECORDS
  always_comb begin
    if (reset_seen) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_half == gate_half);
        assert (gold_llr == gate_llr);
        assert (gold_ill == gate_ill);
        assert (gold_tag == gate_tag);
      end
    end
  end

endmodule

// Port shells of gmd_min_tracker_tb with the cut LLR register as an input, replaced by the
// flattened original and mutant before the proof
(* blackbox *)
module gold
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     metric_valid,
    input  logic        [          1:0]                              metric_rot,
    input  logic                                                     metric_last_rot,
    input  logic        [    QAM_W-1:0]                              metric_qam,
    input  ufloat_t                                                  metric_lambda_inv,
    input  logic                                                     metric_ill,
    input  vec_tag_t                                                 metric_tag,
    input  slot_prior_t                                              metric_prior,
    input  logic        [MAX_CANDS-1:0]                              metric_cand_valid,
    input  point_t      [MAX_CANDS-1:0]                              metric_cand,
    input  aug_metric_t [MAX_CANDS-1:0]                              metric_metric,
    input  logic        [   LAYERS-1:0][ LAYER_IDX_W-1:0]            metric_perm,
    input  logic        [  SLICE_W-1:0]                              metric_slice,
    input  logic                                                     metric_last_slice,
    input  logic        [    QAM_W-1:0]                              metric_qam2,
    input  slot_prior_t                                              metric_prior2,
    input  point_t      [MAX_CANDS-1:0]                              metric_cand2,
    input  logic        [         11:0][       LLR_W-1:0]            slot_llr,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_0,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_1,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_2,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_3,
    output logic                                                     llr_valid,
    output logic                                                     llr_half,
    output logic        [          3:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                                     llr_ill,
    output vec_tag_t                                                 llr_tag
);
endmodule

(* blackbox *)
module gate
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     metric_valid,
    input  logic        [          1:0]                              metric_rot,
    input  logic                                                     metric_last_rot,
    input  logic        [    QAM_W-1:0]                              metric_qam,
    input  ufloat_t                                                  metric_lambda_inv,
    input  logic                                                     metric_ill,
    input  vec_tag_t                                                 metric_tag,
    input  slot_prior_t                                              metric_prior,
    input  logic        [MAX_CANDS-1:0]                              metric_cand_valid,
    input  point_t      [MAX_CANDS-1:0]                              metric_cand,
    input  aug_metric_t [MAX_CANDS-1:0]                              metric_metric,
    input  logic        [   LAYERS-1:0][ LAYER_IDX_W-1:0]            metric_perm,
    input  logic        [  SLICE_W-1:0]                              metric_slice,
    input  logic                                                     metric_last_slice,
    input  logic        [    QAM_W-1:0]                              metric_qam2,
    input  slot_prior_t                                              metric_prior2,
    input  point_t      [MAX_CANDS-1:0]                              metric_cand2,
    input  logic        [         11:0][       LLR_W-1:0]            slot_llr,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_0,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_1,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_2,
    input  logic        [          5:0][       LLR_W-1:0]            rec_llr_3,
    output logic                                                     llr_valid,
    output logic                                                     llr_half,
    output logic        [          3:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                                     llr_ill,
    output vec_tag_t                                                 llr_tag
);
endmodule
