// Flat-port harness around gmd_sic_array for the unit test.
module gmd_sic_array_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cand_valid,
    input  rot_t                                         cand_rot,
    input  vec_tag_t                                     cand_tag,
    input  logic        [MAX_CANDS-1:0]                  cand_cand_valid,
    input  point_t      [MAX_CANDS-1:0]                  cand_cand,
    input  logic        [  SLICE_W-1:0]                  cand_slice,
    input  logic                                         cand_last_slice,
    input  point_t      [MAX_CANDS-1:0]                  cand_cand2,
    output logic                                         metric_valid,
    output logic        [          1:0]                  metric_rot,
    output logic                                         metric_last_rot,
    output logic        [    QAM_W-1:0]                  metric_qam,
    output ufloat_t                                      metric_lambda_inv,
    output logic                                         metric_ill,
    output vec_tag_t                                     metric_tag,
    output slot_prior_t                                  metric_prior,
    output logic        [MAX_CANDS-1:0]                  metric_cand_valid,
    output point_t      [MAX_CANDS-1:0]                  metric_cand,
    output aug_metric_t [MAX_CANDS-1:0]                  metric_metric,
    output logic        [   LAYERS-1:0][LAYER_IDX_W-1:0] metric_perm,
    output logic        [  SLICE_W-1:0]                  metric_slice,
    output logic                                         metric_last_slice,
    output logic        [    QAM_W-1:0]                  metric_qam2,
    output slot_prior_t                                  metric_prior2,
    output point_t      [MAX_CANDS-1:0]                  metric_cand2
);

  gmd_cand_if cand_bus ();
  gmd_metric_if metric_bus ();

  assign cand_bus.valid      = cand_valid;
  assign cand_bus.rot        = cand_rot;
  assign cand_bus.tag        = cand_tag;
  assign cand_bus.cand_valid = cand_cand_valid;
  assign cand_bus.cand       = cand_cand;
  assign cand_bus.slice      = cand_slice;
  assign cand_bus.last_slice = cand_last_slice;
  assign cand_bus.cand2      = cand_cand2;

  gmd_sic_array u_sic_array (
      .clk   (clk),
      .rst_n (rst_n),
      .cand  (cand_bus.dst),
      .metric(metric_bus.src)
  );

  assign metric_valid      = metric_bus.valid;
  assign metric_rot        = metric_bus.rot;
  assign metric_last_rot   = metric_bus.last_rot;
  assign metric_qam        = metric_bus.qam;
  assign metric_lambda_inv = metric_bus.lambda_inv;
  assign metric_ill        = metric_bus.ill;
  assign metric_tag        = metric_bus.tag;
  assign metric_prior      = metric_bus.prior;
  assign metric_cand_valid = metric_bus.cand_valid;
  assign metric_cand       = metric_bus.cand;
  assign metric_metric     = metric_bus.metric;
  assign metric_perm       = metric_bus.perm;
  assign metric_slice      = metric_bus.slice;
  assign metric_last_slice = metric_bus.last_slice;
  assign metric_qam2       = metric_bus.qam2;
  assign metric_prior2     = metric_bus.prior2;
  assign metric_cand2      = metric_bus.cand2;

endmodule
