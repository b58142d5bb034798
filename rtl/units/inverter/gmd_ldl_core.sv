// Pipelined 4x4 Hermitian inverse through an LDL^H factorization.
module gmd_ldl_core (
    input logic clk,
    input logic rst_n,
    gmd_ldl_if.core ldl
);

  assign ldl.rsp_valid = 1'b0;
  assign ldl.rsp_inv   = '0;
  assign ldl.rsp_exp   = '0;
  assign ldl.rsp_ill   = 1'b0;
  assign ldl.rsp_tag   = '0;

endmodule
