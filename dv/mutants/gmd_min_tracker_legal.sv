// Legal metric traffic into the original and the mutated minimum tracker, whose records must agree.
module gmd_min_tracker_legal
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LANES = 4  // NUM_STREAMS 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     metric_valid,
    input logic     [          1:0] metric_rot,
    input logic                     metric_last_rot,
    input logic     [    QAM_W-1:0] metric_qam,
    input ufloat_t                  metric_lambda_inv,
    input logic                     metric_ill,
    input vec_tag_t                 metric_tag,
    input slot_prior_t              metric_prior,
    input logic     [MAX_CANDS-1:0] metric_cand_valid,
    input point_t   [MAX_CANDS-1:0] metric_cand,
    input aug_metric_t [MAX_CANDS-1:0] metric_metric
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
  // A vector of N streams brings rotations 0 to N - 1 in order, and the last one carries last_rot.
  logic [1:0] next_rot;

  always_ff @(posedge clk) begin
    if (!rst_n) next_rot <= '0;
    else if (metric_valid) next_rot <= metric_last_rot ? 2'd0 : metric_rot + 2'd1;
  end

  always_comb begin
    if (rst_n && metric_valid) begin
      assume (metric_rot == next_rot);
      assume (STREAM_CNT_W'(metric_rot) < metric_tag.num_streams);
      assume (metric_tag.num_streams <= STREAM_CNT_W'(ROTATIONS));
      assume (metric_last_rot == (STREAM_CNT_W'(metric_rot) == metric_tag.num_streams - 1'b1));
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

// Port shells of gmd_min_tracker_tb, replaced by the flattened original and mutant before the proof
(* blackbox *)
module gold
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  metric_valid,
    input  logic     [          1:0]                              metric_rot,
    input  logic                                                  metric_last_rot,
    input  logic     [    QAM_W-1:0]                              metric_qam,
    input  ufloat_t                                               metric_lambda_inv,
    input  logic                                                  metric_ill,
    input  vec_tag_t                                              metric_tag,
    input  slot_prior_t                                           metric_prior,
    input  logic     [MAX_CANDS-1:0]                              metric_cand_valid,
    input  point_t   [MAX_CANDS-1:0]                              metric_cand,
    input  aug_metric_t [MAX_CANDS-1:0]                           metric_metric,
    output logic                                                  llr_valid,
    output logic                                                  llr_half,
    output logic     [          3:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                                  llr_ill,
    output vec_tag_t                                              llr_tag
);
endmodule

(* blackbox *)
module gate
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  metric_valid,
    input  logic     [          1:0]                              metric_rot,
    input  logic                                                  metric_last_rot,
    input  logic     [    QAM_W-1:0]                              metric_qam,
    input  ufloat_t                                               metric_lambda_inv,
    input  logic                                                  metric_ill,
    input  vec_tag_t                                              metric_tag,
    input  slot_prior_t                                           metric_prior,
    input  logic     [MAX_CANDS-1:0]                              metric_cand_valid,
    input  point_t   [MAX_CANDS-1:0]                              metric_cand,
    input  aug_metric_t [MAX_CANDS-1:0]                           metric_metric,
    output logic                                                  llr_valid,
    output logic                                                  llr_half,
    output logic     [          3:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                                  llr_ill,
    output vec_tag_t                                              llr_tag
);
endmodule
