// One half of a vector with its state word, two consecutive cycles per vector.
interface gmd_det_if #(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned WORD_W = 1280
);
  import gmd_pkg::*;

  logic                          valid;
  logic                          half;  // 0 then 1; half h carries state word h
  logic [NUM_RX-1:0][CPLX_W-1:0] y;
  logic [WORD_W-1:0]             state;
  vec_tag_t                      tag;
  prior_rec_t                    prior;  // the vector's priors on both halves, zero without PRIOR

  modport src(output valid, half, y, state, tag, prior);
  modport dst(input valid, half, y, state, tag, prior);
endinterface
