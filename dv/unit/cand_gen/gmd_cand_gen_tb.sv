// Flat-port harness around gmd_cand_gen for the unit test.
module gmd_cand_gen_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rot_valid,
    input  rot_t                           rot_rot,
    input  vec_tag_t                       rot_tag,
    output logic                           cand_valid,
    output rot_t                           cand_rot,
    output vec_tag_t                       cand_tag,
    output logic     [MAX_CANDS-1:0]       cand_cand_valid,
    output point_t   [MAX_CANDS-1:0]       cand_cand,
    output logic     [SLICE_W-1:0]         cand_slice,
    output logic                           cand_last_slice,
    output point_t   [MAX_CANDS-1:0]       cand_cand2
);

  gmd_rot_if rot_bus ();
  gmd_cand_if cand_bus ();

  assign rot_bus.valid = rot_valid;
  assign rot_bus.rot   = rot_rot;
  assign rot_bus.tag   = rot_tag;

  gmd_cand_gen u_cand_gen (
      .clk  (clk),
      .rst_n(rst_n),
      .rot  (rot_bus.dst),
      .cand (cand_bus.src)
  );

  assign cand_valid      = cand_bus.valid;
  assign cand_rot        = cand_bus.rot;
  assign cand_tag        = cand_bus.tag;
  assign cand_cand_valid = cand_bus.cand_valid;
  assign cand_cand       = cand_bus.cand;
  assign cand_slice      = cand_bus.slice;
  assign cand_last_slice = cand_bus.last_slice;
  assign cand_cand2      = cand_bus.cand2;

endmodule
