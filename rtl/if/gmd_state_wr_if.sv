// Preprocessing writes one state word per valid cycle into the filling bank.
interface gmd_state_wr_if #(
    parameter int unsigned WORD_W = 1280
);
  import gmd_pkg::*;

  logic              valid;
  logic              bank;
  logic [SC_W-1:0]   sc;
  logic              word;  // 0 then 1 for every subcarrier
  logic [WORD_W-1:0] data;
  logic              last_sc;  // subcarrier is the packet's last
  logic              ill;  // subcarrier is ill-conditioned, valid with word 1

  modport src(output valid, bank, sc, word, data, last_sc, ill);
  modport dst(input valid, bank, sc, word, data, last_sc, ill);
endinterface
