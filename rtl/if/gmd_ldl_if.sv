// Inverter schedule and the 4x4 LDL^H inversion core.
interface gmd_ldl_if #(
    parameter int unsigned TAG_W = 8
);
  import gmd_pkg::*;

  localparam int unsigned DIM = 4;
  localparam int unsigned ENTRIES = DIM * (DIM + 1) / 2;

  // REQUEST, at most one every 4 cycles
  logic                                    req_valid;
  logic [ENTRIES-1:0][2*INV_MANT_W-1:0]    req_a;  // upper triangle, row-major, {imag, real}
  logic signed [INV_EXP_W-1:0]             req_exp;
  logic [INV_MANT_W-1:0]                   req_lambda_mant;  // unsigned, scaled by 2^req_exp
  logic [DIM-1:0]                          req_pad;  // padded pivots, never clamped or flagged
  logic [TAG_W-1:0]                        req_tag;

  // RESPONSE, fixed latency
  logic                                    rsp_valid;
  logic [ENTRIES-1:0][2*INV_MANT_W-1:0]    rsp_inv;  // upper triangle of A^-1
  logic signed [INV_EXP_W-1:0]             rsp_exp;
  logic                                    rsp_ill;  // an unpadded pivot was clamped
  // The inverter's fixed schedule knows which subcarrier a response belongs to, so the tag is optional.
  // verilator lint_off UNUSEDSIGNAL
  logic [TAG_W-1:0]                        rsp_tag;
  // verilator lint_on UNUSEDSIGNAL

  modport sched(
      output req_valid, req_a, req_exp, req_lambda_mant, req_pad, req_tag,
      input rsp_valid, rsp_inv, rsp_exp, rsp_ill, rsp_tag);
  modport core(
      input req_valid, req_a, req_exp, req_lambda_mant, req_pad, req_tag,
      output rsp_valid, rsp_inv, rsp_exp, rsp_ill, rsp_tag);
endinterface
