// Detection sequencer reads state words from the draining bank.
interface gmd_state_rd_if #(
    parameter int unsigned WORD_W = 1280
);
  import gmd_pkg::*;

  logic              req;
  logic              bank;
  logic [SC_W-1:0]   sc;
  logic              word;
  logic              rsp_valid;  // STATE_RD_LAT cycles after req
  logic [WORD_W-1:0] rsp_data;

  modport seq(output req, bank, sc, word, input rsp_valid, rsp_data);
  modport mem(input req, bank, sc, word, output rsp_valid, rsp_data);
endinterface
