// SIC lane array to the minimum tracker: the metric D' of every candidate of a rotation.
interface gmd_metric_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic                          valid;
  logic [1:0]                    rot;
  logic                          last_rot;
  logic [QAM_W-1:0]              qam;  // soft stream's constellation, layer 3
  ufloat_t                       lambda_inv;
  logic                          ill;
  vec_tag_t                      tag;
  slot_prior_t                   prior;  // soft stream's L_A, zero without PRIOR
  logic [MAX_CANDS-1:0]          cand_valid;
  point_t [MAX_CANDS-1:0]        cand;
  aug_metric_t [MAX_CANDS-1:0]   metric;
  // PAIR MODE, a rotation in PAIR_SLICES consecutive cycles
  logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm;  // stream of layer i
  logic [SLICE_W-1:0]            slice;  // zero in the other form
  logic                          last_slice;  // set in the other form
  logic [QAM_W-1:0]              qam2;  // layer 2's constellation
  slot_prior_t                   prior2;  // layer 2's L_A
  point_t [MAX_CANDS-1:0]        cand2;  // layer 2

  modport src(
      output valid, rot, last_rot, qam, lambda_inv, ill, tag, prior, cand_valid, cand, metric, perm,
      slice, last_slice, qam2, prior2, cand2);
  modport dst(
      input valid, rot, last_rot, qam, lambda_inv, ill, tag, prior, cand_valid, cand, metric, perm,
      slice, last_slice, qam2, prior2, cand2);
endinterface
