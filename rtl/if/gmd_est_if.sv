// Unbiased estimates of one half of the streams with their SINRs.
interface gmd_est_if #(
    parameter int unsigned LANES = 4
);
  import gmd_pkg::*;

  logic                           valid;
  logic                           half;
  logic [LANES-1:0][2*EST_W-1:0]  est;  // {imag, real}, Q4.14, normalized constellation
  ufloat_t [LANES-1:0]            sinr;
  logic                           ill;
  vec_tag_t                       tag;

  modport src(output valid, half, est, sinr, ill, tag);
  modport dst(input valid, half, est, sinr, ill, tag);
endinterface
