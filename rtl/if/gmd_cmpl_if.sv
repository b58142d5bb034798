// LLR assembler reports every record that enters the output buffer.
interface gmd_cmpl_if;
  import gmd_pkg::*;

  logic                rec;
  logic [PKT_ID_W-1:0] rec_id;
  logic                rec_erasure;
  logic                rec_last;  // last record of the packet

  modport src(output rec, rec_id, rec_erasure, rec_last);
  modport dst(input rec, rec_id, rec_erasure, rec_last);
endinterface
