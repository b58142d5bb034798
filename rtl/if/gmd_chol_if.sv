// Permuted Cholesky unit to the inverter's packer: one rotation per valid cycle, rotation 0 first.
interface gmd_chol_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic              valid;
  logic [1:0]        rot;
  logic [SC_W-1:0]   sc;
  rot_state_t        factor;  // zero for rotations at or above the stream count
  // SUBCARRIER FIELDS, valid with rotation 3
  logic [P_W-1:0]    lambda_d;
  ufloat_t           lambda_inv;
  logic              ill;  // A block, any rotation's pivot or the DRSD floor

  modport src(output valid, rot, sc, factor, lambda_d, lambda_inv, ill);
  modport dst(input valid, rot, sc, factor, lambda_d, lambda_inv, ill);
endinterface
