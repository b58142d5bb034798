// Channel-state memory and job control: bank ownership and write retirement.
interface gmd_bank_if;
  import gmd_pkg::*;

  // Job control owns the bank states
  bank_state_e [BANKS-1:0] state;
  logic [BANKS-1:0]        squash;  // drop writes to this bank (aborted while filling)

  // One event per subcarrier when its word 1 is written or dropped
  logic                    retire;
  logic                    retire_bank;
  logic                    retire_last;
  logic                    retire_ill;
  logic                    retire_dropped;

  modport ctrl(output state, squash, input retire, retire_bank, retire_last, retire_ill, retire_dropped);
  modport mem(input state, squash, output retire, retire_bank, retire_last, retire_ill, retire_dropped);
endinterface
