// Job control and the detection sequencer: detection order, bank release and ABORT.DET.
interface gmd_det_ctrl_if;
  import gmd_pkg::*;

  // HEAD OF THE DETECTION ORDER
  logic                head_valid;
  desc_t               head_desc;  // held in the order entry, never read back from a bank
  logic                head_bank;
  logic                head_drain;  // aborted while filling: every vector yields an erasure
  logic                head_ready;  // bank filled, or head_drain
  logic                head_take;  // sequencer starts the head packet

  // PROGRESS
  logic                bank_release;  // last state read of the packet in release_bank
  logic                release_bank;
  logic                vec_done;  // last vector of the current packet taken

  // ABORT.DET, matched by packet ID inside the sequencer
  // The name clashes only with a C++ word inside the simulator's generated model, which mangles it.
  // verilator lint_off SYMRSVDWORD
  logic                abort;
  // verilator lint_on SYMRSVDWORD
  logic [PKT_ID_W-1:0] abort_id;
  logic                abort_hit;  // one cycle after abort
  logic                abort_miss;

  // FRAMING
  logic                frame_err;
  logic [PKT_ID_W-1:0] frame_err_id;
  logic                prior_frame_err;  // missing or early tlast on s_axis_prior, once per pass
  logic [PKT_ID_W-1:0] prior_frame_err_id;

  modport ctrl(
      output head_valid, head_desc, head_bank, head_drain, head_ready, abort, abort_id,
      input head_take, bank_release, release_bank, vec_done, abort_hit, abort_miss, frame_err,
      frame_err_id, prior_frame_err, prior_frame_err_id);
  modport seq(
      input head_valid, head_desc, head_bank, head_drain, head_ready, abort, abort_id,
      output head_take, bank_release, release_bank, vec_done, abort_hit, abort_miss, frame_err,
      frame_err_id, prior_frame_err, prior_frame_err_id);
endinterface
