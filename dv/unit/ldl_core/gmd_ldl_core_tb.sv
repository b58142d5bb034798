// Flat-port wrapper of the LDL^H core for the unit test.
module gmd_ldl_core_tb
  import gmd_pkg::*;
#(
    parameter int unsigned TAG_W = 11
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              req_valid,
    input  logic        [10*2*INV_MANT_W-1:0] req_a,
    input  logic signed [      INV_EXP_W-1:0] req_exp,
    input  logic        [     INV_MANT_W-1:0] req_lambda_mant,
    input  logic        [                3:0] req_pad,
    input  logic        [          TAG_W-1:0] req_tag,
    output logic                              rsp_valid,
    output logic        [10*2*INV_MANT_W-1:0] rsp_inv,
    output logic signed [      INV_EXP_W-1:0] rsp_exp,
    output logic                              rsp_ill,
    output logic        [          TAG_W-1:0] rsp_tag
);

  gmd_ldl_if #(.TAG_W(TAG_W)) ldl ();

  assign ldl.req_valid       = req_valid;
  assign ldl.req_a           = req_a;
  assign ldl.req_exp         = req_exp;
  assign ldl.req_lambda_mant = req_lambda_mant;
  assign ldl.req_pad         = req_pad;
  assign ldl.req_tag         = req_tag;
  assign rsp_valid           = ldl.rsp_valid;
  assign rsp_inv             = ldl.rsp_inv;
  assign rsp_exp             = ldl.rsp_exp;
  assign rsp_ill             = ldl.rsp_ill;
  assign rsp_tag             = ldl.rsp_tag;

  gmd_ldl_core u_core (
      .clk  (clk),
      .rst_n(rst_n),
      .ldl  (ldl)
  );

endmodule
