// Soft means and variances of every stream of one vector.
interface gmd_soft_if #(
    parameter int unsigned NUM_STREAMS = 8
);
  import gmd_pkg::*;

  logic                                  valid;
  logic [NUM_STREAMS-1:0][2*XBAR_W-1:0]  xbar;  // {imag, real}, Q2.14
  logic [NUM_STREAMS-1:0][VAR_W-1:0]     variance;  // U2.14

  modport src(output valid, xbar, variance);
  modport dst(input valid, xbar, variance);
endinterface
