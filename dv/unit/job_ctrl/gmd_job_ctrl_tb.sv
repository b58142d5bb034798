// Flat-port wrapper that lets the testbench drive job control's interfaces.
module gmd_job_ctrl_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 4,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_SUBCARRIERS = 256,
    localparam int unsigned DESC_W = $bits(desc_t)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // INGEST
    output logic                   pre_head_valid,
    output logic [     DESC_W-1:0] pre_head_desc,
    output logic                   pre_start,
    output logic                   pre_start_bank,
    output logic [    FLOOR_W-1:0] pre_start_floor,
    output logic [ILL_SHIFT_W-1:0] pre_start_ill_shift,
    output logic                   pre_abort,
    input  logic                   noise_ready,
    input  logic                   chan_done,
    input  logic                   sc_issue,
    input  logic                   sc_issue_bank,
    input  logic                   chan_frame_err,
    input  logic [   PKT_ID_W-1:0] chan_frame_err_id,

    // STATE MEMORY
    output logic [2*BANKS-1:0] bank_state,
    output logic [  BANKS-1:0] bank_squash,
    input  logic               retire,
    input  logic               retire_bank,
    input  logic               retire_last,
    input  logic               retire_ill,
    input  logic               retire_dropped,

    // SEQUENCER
    output logic                det_head_valid,
    output logic [  DESC_W-1:0] det_head_desc,
    output logic                det_head_bank,
    output logic                det_head_drain,
    output logic                det_head_ready,
    output logic                det_abort,
    output logic [PKT_ID_W-1:0] det_abort_id,
    input  logic                head_take,
    input  logic                bank_release,
    input  logic                release_bank,
    input  logic                vec_done,
    input  logic                abort_hit,
    input  logic                abort_miss,
    input  logic                vec_frame_err,
    input  logic [PKT_ID_W-1:0] vec_frame_err_id,
    input  logic                prior_frame_err,
    input  logic [PKT_ID_W-1:0] prior_frame_err_id,

    // ASSEMBLER
    input logic                rec,
    input logic [PKT_ID_W-1:0] rec_id,
    input logic                rec_erasure,
    input logic                rec_last
);

  gmd_pre_ctrl_if u_pre_ctrl ();
  gmd_bank_if u_bank ();
  gmd_det_ctrl_if u_det_ctrl ();
  gmd_cmpl_if u_cmpl ();

  // INGEST
  assign pre_head_valid           = u_pre_ctrl.head_valid;
  assign pre_head_desc            = u_pre_ctrl.head_desc;
  assign pre_start                = u_pre_ctrl.start;
  assign pre_start_bank           = u_pre_ctrl.start_bank;
  assign pre_start_floor          = u_pre_ctrl.start_floor;
  assign pre_start_ill_shift      = u_pre_ctrl.start_ill_shift;
  assign pre_abort                = u_pre_ctrl.abort;
  assign u_pre_ctrl.noise_ready   = noise_ready;
  assign u_pre_ctrl.chan_done     = chan_done;
  assign u_pre_ctrl.sc_issue      = sc_issue;
  assign u_pre_ctrl.sc_issue_bank = sc_issue_bank;
  assign u_pre_ctrl.frame_err     = chan_frame_err;
  assign u_pre_ctrl.frame_err_id  = chan_frame_err_id;

  // STATE MEMORY
  assign bank_state               = u_bank.state;
  assign bank_squash              = u_bank.squash;
  assign u_bank.retire            = retire;
  assign u_bank.retire_bank       = retire_bank;
  assign u_bank.retire_last       = retire_last;
  assign u_bank.retire_ill        = retire_ill;
  assign u_bank.retire_dropped    = retire_dropped;

  // SEQUENCER
  assign det_head_valid           = u_det_ctrl.head_valid;
  assign det_head_desc            = u_det_ctrl.head_desc;
  assign det_head_bank            = u_det_ctrl.head_bank;
  assign det_head_drain           = u_det_ctrl.head_drain;
  assign det_head_ready           = u_det_ctrl.head_ready;
  assign det_abort                = u_det_ctrl.abort;
  assign det_abort_id             = u_det_ctrl.abort_id;
  assign u_det_ctrl.head_take     = head_take;
  assign u_det_ctrl.bank_release  = bank_release;
  assign u_det_ctrl.release_bank  = release_bank;
  assign u_det_ctrl.vec_done      = vec_done;
  assign u_det_ctrl.abort_hit     = abort_hit;
  assign u_det_ctrl.abort_miss    = abort_miss;
  assign u_det_ctrl.frame_err     = vec_frame_err;
  assign u_det_ctrl.frame_err_id  = vec_frame_err_id;
  assign u_det_ctrl.prior_frame_err = prior_frame_err;
  assign u_det_ctrl.prior_frame_err_id = prior_frame_err_id;

  // ASSEMBLER
  assign u_cmpl.rec               = rec;
  assign u_cmpl.rec_id            = rec_id;
  assign u_cmpl.rec_erasure       = rec_erasure;
  assign u_cmpl.rec_last          = rec_last;

  gmd_job_ctrl #(
      .NUM_RX         (NUM_RX),
      .NUM_STREAMS    (NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq),
      .pre_ctrl(u_pre_ctrl),
      .bank    (u_bank),
      .det_ctrl(u_det_ctrl),
      .cmpl    (u_cmpl)
  );

endmodule
