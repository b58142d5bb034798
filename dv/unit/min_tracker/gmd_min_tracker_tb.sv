// Flat-port harness around gmd_min_tracker for the unit test.
module gmd_min_tracker_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 8,
    localparam int unsigned LANES       = NUM_STREAMS / 2
) (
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
    output logic                                                     llr_valid,
    output logic                                                     llr_half,
    output logic        [    LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_llr,
    output logic                                                     llr_ill,
    output vec_tag_t                                                 llr_tag
);

  gmd_metric_if metric_bus ();
  gmd_llr_if #(.LANES(LANES)) llr_bus ();

  assign metric_bus.valid      = metric_valid;
  assign metric_bus.rot        = metric_rot;
  assign metric_bus.last_rot   = metric_last_rot;
  assign metric_bus.qam        = metric_qam;
  assign metric_bus.lambda_inv = metric_lambda_inv;
  assign metric_bus.ill        = metric_ill;
  assign metric_bus.tag        = metric_tag;
  assign metric_bus.prior      = metric_prior;
  assign metric_bus.cand_valid = metric_cand_valid;
  assign metric_bus.cand       = metric_cand;
  assign metric_bus.metric     = metric_metric;
  assign metric_bus.perm       = metric_perm;
  assign metric_bus.slice      = metric_slice;
  assign metric_bus.last_slice = metric_last_slice;
  assign metric_bus.qam2       = metric_qam2;
  assign metric_bus.prior2     = metric_prior2;
  assign metric_bus.cand2      = metric_cand2;

  gmd_min_tracker #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_min_tracker (
      .clk   (clk),
      .rst_n (rst_n),
      .metric(metric_bus.dst),
      .llr   (llr_bus.src)
  );

  assign llr_valid = llr_bus.valid;
  assign llr_half  = llr_bus.half;
  assign llr_llr   = llr_bus.llr;
  assign llr_ill   = llr_bus.ill;
  assign llr_tag   = llr_bus.tag;

endmodule
