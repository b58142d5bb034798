// Job control and channel ingest: packet start, abort and framing events.
interface gmd_pre_ctrl_if;
  import gmd_pkg::*;

  // QUEUE HEAD
  logic                   head_valid;  // descriptor queue not empty
  // Ingest reads only the counts and the packet ID of the descriptor.
  // verilator lint_off UNUSEDSIGNAL
  desc_t                  head_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                   noise_ready;  // head packet's noise beat taken and whitening done

  // START
  logic                   start;  // pops the head into bank start_bank
  logic                   start_bank;
  logic [FLOOR_W-1:0]     start_floor;
  logic [ILL_SHIFT_W-1:0] start_ill_shift;

  // PROGRESS
  logic                   chan_done;  // last channel beat of the filling packet taken
  logic                   sc_issue;  // one subcarrier left ingest
  logic                   sc_issue_bank;

  // ABORT.PRE, already matched to the filling packet by job control
  // The name clashes only with a C++ word inside the simulator's generated model, which mangles it.
  // verilator lint_off SYMRSVDWORD
  logic                   abort;
  // verilator lint_on SYMRSVDWORD

  // FRAMING
  logic                   frame_err;
  logic [PKT_ID_W-1:0]    frame_err_id;

  modport ctrl(
      output head_valid, head_desc, start, start_bank, start_floor, start_ill_shift, abort,
      input noise_ready, chan_done, sc_issue, sc_issue_bank, frame_err, frame_err_id);
  modport ingest(
      input head_valid, head_desc, start, start_bank, start_floor, start_ill_shift, abort,
      output noise_ready, chan_done, sc_issue, sc_issue_bank, frame_err, frame_err_id);
  modport mon(
      input head_valid, head_desc, start, start_bank, start_floor, start_ill_shift, abort,
      input noise_ready, chan_done, sc_issue, sc_issue_bank, frame_err, frame_err_id);
endinterface
