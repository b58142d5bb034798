// Output buffer credits and per-path record retirement.
interface gmd_credit_if;
  import gmd_pkg::*;

  logic       beat_return;  // one output beat left the buffer
  logic       rec_done;  // one record entered the buffer
  path_e      rec_path;

  modport buffer(output beat_return, rec_done, rec_path);
  modport seq(input beat_return, rec_done, rec_path);
endinterface
