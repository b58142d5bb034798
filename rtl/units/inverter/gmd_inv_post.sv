// Bias, SINR and V-BLAST order from the diagonal of P^-1.
module gmd_inv_post
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W       = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic    [ NUM_STREAMS-1:0][  INV_MANT_W-1:0] in_diag_mant,    // signed
    input  logic    [ NUM_STREAMS-1:0][   INV_EXP_W-1:0] in_diag_exp,     // signed
    input  logic    [         P_W-1:0]                   in_lambda,
    input  logic    [STREAM_CNT_W-1:0]                   in_num_streams,
    input  logic    [       TAG_W-1:0]                   in_tag,
    output logic                                         out_valid,
    output ufloat_t [ NUM_STREAMS-1:0]                   out_bias,
    output ufloat_t [ NUM_STREAMS-1:0]                   out_sinr,
    output logic    [ NUM_STREAMS-1:0][STREAM_IDX_W-1:0] out_order,
    output logic    [       TAG_W-1:0]                   out_tag
);

  assign out_valid = 1'b0;
  assign out_bias  = '0;
  assign out_sinr  = '0;
  assign out_order = '0;
  assign out_tag   = '0;

endmodule
