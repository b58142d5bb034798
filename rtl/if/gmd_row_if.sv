// Normalized channel rows, one antenna per cycle, NUM_RX consecutive rows per subcarrier.
interface gmd_row_if #(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8
);
  import gmd_pkg::*;

  logic                                     valid;
  logic [$clog2(NUM_RX)-1:0]                row;  // antenna index
  logic                                     last_row;
  logic [NUM_STREAMS-1:0][CPLX_W-1:0]       h_norm;  // 2^e w_k h_k, Q1.15
  logic [NUM_STREAMS-1:0][CPLX_W-1:0]       h_fold;  // 2^e w_k^2 h_k, Q1.15
  logic [NOISE_W-1:0]                       noise_var;  // X_k' = max(X_k, 16), U0.32, 0 above num_rx
  pre_tag_t                                 tag;

  modport src(output valid, row, last_row, h_norm, h_fold, noise_var, tag);
  modport dst(input valid, row, last_row, h_norm, h_fold, noise_var, tag);
endinterface
