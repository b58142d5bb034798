// LLRs of one half of the streams, MAX_SYM_BITS lanes per stream, bit 0 first.
interface gmd_llr_if #(
    parameter int unsigned LANES = 4
);
  import gmd_pkg::*;

  logic                                           valid;
  logic                                           half;
  logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0]  llr;
  logic                                           ill;
  vec_tag_t                                       tag;

  modport src(output valid, half, llr, ill, tag);
  modport dst(input valid, half, llr, ill, tag);
endinterface
