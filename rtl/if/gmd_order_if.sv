// Inverter to permuted Cholesky unit: V-BLAST order of one DRSD subcarrier.
interface gmd_order_if;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  logic                                valid;
  logic                                bank;
  logic [SC_W-1:0]                     sc;  // with bank, reads the Cholesky unit's ring of P
  logic [LAYERS-1:0][LAYER_IDX_W-1:0]  order;  // used streams strongest first, then unused ones
  logic                                ill;  // inverter flag, a clamped pivot or a weak stream of the A block

  modport src(output valid, bank, sc, order, ill);
  modport dst(input valid, bank, sc, order, ill);
endinterface
