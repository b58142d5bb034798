// Candidate generator to the SIC lane array: a rotation with its soft-layer candidates.
interface gmd_cand_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic                          valid;
  rot_t                          rot;
  vec_tag_t                      tag;
  logic [MAX_CANDS-1:0]          cand_valid;  // valid candidates are packed from index 0
  point_t [MAX_CANDS-1:0]        cand;  // layer 3
  // PAIR MODE, a rotation in PAIR_SLICES consecutive cycles
  logic [SLICE_W-1:0]            slice;  // zero in the other form
  logic                          last_slice;  // last cycle of the rotation, set in the other form
  point_t [MAX_CANDS-1:0]        cand2;  // layer 2, zero in the other form

  modport src(output valid, rot, tag, cand_valid, cand, slice, last_slice, cand2);
  modport dst(input valid, rot, tag, cand_valid, cand, slice, last_slice, cand2);
endinterface
