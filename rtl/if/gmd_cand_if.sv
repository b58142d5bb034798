// Candidate generator to the SIC lane array: a rotation with its soft-layer candidates.
interface gmd_cand_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic                          valid;
  rot_t                          rot;
  vec_tag_t                      tag;
  logic [MAX_CANDS-1:0]          cand_valid;  // valid candidates are packed from index 0
  point_t [MAX_CANDS-1:0]        cand;

  modport src(output valid, rot, tag, cand_valid, cand);
  modport dst(input valid, rot, tag, cand_valid, cand);
endinterface
