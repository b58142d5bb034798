// Upper triangle of the regularized Gram matrix, one subcarrier per valid cycle.
interface gmd_gram_if #(
    parameter int unsigned NUM_STREAMS = 8
);
  import gmd_pkg::*;

  localparam int unsigned ENTRIES = NUM_STREAMS * (NUM_STREAMS + 1) / 2;

  logic                                  valid;
  // Row-major over i <= j: (0,0), (0,1), ... (0,N-1), (1,1), ...; each {imag, real}
  logic [ENTRIES-1:0][2*P_W-1:0]         p_upper;
  pre_tag_t                              tag;

  modport src(output valid, p_upper, tag);
  modport dst(input valid, p_upper, tag);
endinterface
