// DRSD front end to the candidate generator: one rotation per valid cycle.
interface gmd_rot_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic     valid;
  rot_t     rot;
  vec_tag_t tag;

  modport src(output valid, rot, tag);
  modport dst(input valid, rot, tag);
endinterface
