// Job control: descriptors, packet start, banks, aborts, completions and status.
module gmd_job_ctrl
  import gmd_pkg::*;
  import gmd_job_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024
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

    output logic irq,

    gmd_pre_ctrl_if.ctrl pre_ctrl,
    gmd_bank_if.ctrl     bank,
    gmd_det_ctrl_if.ctrl det_ctrl,
    gmd_cmpl_if.dst      cmpl
);

  localparam int unsigned CMPL_LEVEL_W = $clog2(CMPL_DEPTH) + 1;

  // Registers
  desc_t                          staged_desc;
  logic        [     FLOOR_W-1:0] reg_floor;
  logic        [ ILL_SHIFT_W-1:0] ill_shift;
  logic                           push_cmd;
  logic                           abort_cmd;
  logic                           abort_stage_det;
  logic        [    PKT_ID_W-1:0] abort_id;
  logic                           cmpl_pop_cmd;
  logic        [    STATUS_W-2:0] status_set;

  // Descriptor queue
  logic                           desc_illegal;
  logic                           desc_push;
  desc_t                          desc_head;
  logic                           desc_head_mark;
  logic                           desc_empty;
  logic                           desc_full;
  logic        [     LEVEL_W-1:0] desc_level;
  logic                           desc_dup_hit;
  logic                           desc_find_hit;
  logic                           desc_find_marked;
  logic                           desc_mark;

  // Detection order
  logic                           start;
  logic        [     ENTRY_W-1:0] alloc_entry;
  logic                           order_head_valid;
  logic        [     ENTRY_W-1:0] order_head_entry;
  desc_t                          order_head_desc;
  logic                           order_head_bank;
  logic                           order_head_drain;
  logic                           order_retire;
  logic        [     ENTRY_W-1:0] retire_entry;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads retire_id, to compare it with the assembler's rec_id.
  logic        [    PKT_ID_W-1:0] retire_id;
  // verilator lint_on UNUSEDSIGNAL
  logic                           retire_aborted;
  logic        [    SC_CNT_W-1:0] retire_ill;
  logic        [     LEVEL_W-1:0] started;
  logic                           order_dup_hit;
  logic                           waiting_hit;
  logic                           taken_hit;
  logic        [     ENTRY_W-1:0] find_entry;
  logic                           find_aborted;
  logic                           find_bank;
  logic                           pre_aborted;
  logic                           mark_drain;
  logic                           ill_inc;
  logic        [     ENTRY_W-1:0] ill_entry;

  // Banks
  logic                           any_free;
  logic                           free_bank;
  bank_state_e [       BANKS-1:0] bank_state;
  logic        [       BANKS-1:0] bank_squash;

  // Packet in channel input
  logic                           input_active;
  logic                           input_bank;
  logic        [     ENTRY_W-1:0] input_entry;
  logic        [    PKT_ID_W-1:0] input_id;

  // Aborts
  logic                           pre_hit;
  logic                           det_forward;
  logic                           det_open;  // the last packet taken still has vectors to take
  logic        [     ENTRY_W-1:0] det_entry;
  logic                           det_pending;
  logic        [     ENTRY_W-1:0] det_pending_entry;
  logic                           abort_acted;
  logic                           abort_missed;

  // Completions
  logic        [     COUNT_W-1:0] record_count;
  logic        [     COUNT_W-1:0] erasure_count;
  cmpl_t                          cmpl_entry;
  cmpl_t                          cmpl_head;
  logic                           cmpl_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads cmpl_full, because the start rule keeps the queue from overflowing.
  logic                           cmpl_full;
  // verilator lint_on UNUSEDSIGNAL
  logic        [CMPL_LEVEL_W-1:0] cmpl_level;
  logic                           cmpl_pop;

  // REGISTER FILE
  gmd_apb_regs #(
      .NUM_RX         (NUM_RX),
      .NUM_STREAMS    (NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .staged_desc    (staged_desc),
      .reg_floor      (reg_floor),
      .ill_shift      (ill_shift),
      .push_cmd       (push_cmd),
      .abort_cmd      (abort_cmd),
      .abort_stage_det(abort_stage_det),
      .abort_id       (abort_id),
      .cmpl_pop_cmd   (cmpl_pop_cmd),
      .status_set     (status_set),
      .chan_frame_id  (pre_ctrl.frame_err_id),
      .vec_frame_id   (det_ctrl.frame_err_id),
      .desc_level     (desc_level),
      .started_level  (started),
      .cmpl_level     (LEVEL_W'(cmpl_level)),
      .bank_state     (bank_state),
      .bank_squash    (bank_squash),
      .cmpl_head      (cmpl_head),
      .cmpl_valid     (!cmpl_empty),
      .irq            (irq)
  );

  // DESCRIPTOR CHECK
  always_comb begin
    desc_illegal = 1'b0;
    if ((staged_desc.num_streams == '0) || (staged_desc.num_streams > STREAM_CNT_W'(NUM_STREAMS)))
      desc_illegal = 1'b1;
    if ((staged_desc.num_rx < staged_desc.num_streams) ||
        (staged_desc.num_rx > STREAM_CNT_W'(NUM_RX)))
      desc_illegal = 1'b1;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if ((STREAM_CNT_W'(s) < staged_desc.num_streams) &&
          ((staged_desc.qam[s] < QAM_4) || (staged_desc.qam[s] > QAM_1024)))
        desc_illegal = 1'b1;
    end
    if ((staged_desc.num_sc == '0) || (staged_desc.num_sc > SC_CNT_W'(MAX_SUBCARRIERS)))
      desc_illegal = 1'b1;
    if (staged_desc.num_sym == '0) desc_illegal = 1'b1;

    // DRSD limits
    if (staged_desc.mode == MODE_DRSD) begin
      if (staged_desc.num_streams > STREAM_CNT_W'(DRSD_MAX_STREAMS)) desc_illegal = 1'b1;
      for (int s = 0; s < MAX_STREAMS; s++) begin
        if ((STREAM_CNT_W'(s) < staged_desc.num_streams) && (staged_desc.qam[s] > QAM_64))
          desc_illegal = 1'b1;
      end
    end

    if (desc_dup_hit || order_dup_hit) desc_illegal = 1'b1;
  end

  assign desc_push = push_cmd && !desc_illegal && (!desc_full || start);

  // DESCRIPTOR QUEUE
  gmd_job_desc_queue u_desc_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (desc_push),
      .push_desc  (staged_desc),
      .pop        (start),
      .head_desc  (desc_head),
      .head_mark  (desc_head_mark),
      .empty      (desc_empty),
      .full       (desc_full),
      .level      (desc_level),
      .dup_id     (staged_desc.pkt_id),
      .dup_hit    (desc_dup_hit),
      .find_id    (abort_id),
      .find_hit   (desc_find_hit),
      .find_marked(desc_find_marked),
      .mark       (desc_mark)
  );

  // PACKET START
  assign start = !desc_empty && any_free && pre_ctrl.noise_ready &&
      ((LEVEL_W + 1)'(started) + (LEVEL_W + 1)'(cmpl_level) < (LEVEL_W + 1)'(CMPL_DEPTH));

  assign pre_ctrl.head_valid = !desc_empty;
  assign pre_ctrl.head_desc = desc_head;
  assign pre_ctrl.start = start;
  assign pre_ctrl.start_bank = free_bank;
  assign pre_ctrl.start_floor = reg_floor;
  assign pre_ctrl.start_ill_shift = ill_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_active <= 1'b0;
    end else if (start) begin
      input_active <= 1'b1;
    end else if (pre_ctrl.chan_done) begin
      input_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      input_bank  <= free_bank;
      input_entry <= alloc_entry;
      input_id    <= desc_head.pkt_id;
    end
  end

  // DETECTION ORDER
  gmd_job_order u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (start),
      .alloc_desc    (desc_head),
      .alloc_bank    (free_bank),
      .alloc_drain   (desc_head_mark),
      .alloc_entry   (alloc_entry),
      .head_valid    (order_head_valid),
      .head_entry    (order_head_entry),
      .head_desc     (order_head_desc),
      .head_bank     (order_head_bank),
      .head_drain    (order_head_drain),
      .take          (det_ctrl.head_take),
      .retire        (order_retire),
      .retire_entry  (retire_entry),
      .retire_id     (retire_id),
      .retire_aborted(retire_aborted),
      .retire_ill    (retire_ill),
      .started       (started),
      .dup_id        (staged_desc.pkt_id),
      .dup_hit       (order_dup_hit),
      .find_id       (abort_id),
      .waiting_hit   (waiting_hit),
      .taken_hit     (taken_hit),
      .find_entry    (find_entry),
      .find_aborted  (find_aborted),
      .find_bank     (find_bank),
      .mark_drain    (mark_drain),
      .mark_pre      (pre_hit),
      .pre_entry     (input_entry),
      .pre_aborted   (pre_aborted),
      .mark_aborted  (det_pending && det_ctrl.abort_hit),
      .det_entry     (det_pending_entry),
      .ill_inc       (ill_inc),
      .ill_entry     (ill_entry)
  );

  assign det_ctrl.head_valid = order_head_valid;
  assign det_ctrl.head_desc  = order_head_desc;
  assign det_ctrl.head_bank  = order_head_bank;
  assign det_ctrl.head_drain = order_head_drain;
  assign det_ctrl.head_ready = order_head_drain || (bank_state[order_head_bank] == BANK_READY);

  // BANKS
  gmd_job_banks u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_bank    (free_bank),
      .start_entry   (alloc_entry),
      .start_discard (desc_head_mark),
      .any_free      (any_free),
      .free_bank     (free_bank),
      .chan_done     (pre_ctrl.chan_done),
      .input_bank    (input_bank),
      .sc_issue      (pre_ctrl.sc_issue),
      .sc_issue_bank (pre_ctrl.sc_issue_bank),
      .retire        (bank.retire),
      .retire_bank   (bank.retire_bank),
      .retire_last   (bank.retire_last),
      .retire_ill    (bank.retire_ill),
      .retire_dropped(bank.retire_dropped),
      .squash_set    (pre_hit),
      .discard_set   (mark_drain),
      .discard_bank  (find_bank),
      .take          (det_ctrl.head_take && !order_head_drain),
      .take_bank     (order_head_bank),
      .release_valid (det_ctrl.bank_release),
      .release_bank  (det_ctrl.release_bank),
      .entry_retire  (order_retire),
      .entry_retired (retire_entry),
      .ill_inc       (ill_inc),
      .ill_entry     (ill_entry),
      .state         (bank_state),
      .squash        (bank_squash)
  );

  assign bank.state = bank_state;
  assign bank.squash = bank_squash;

  // ABORT
  // An abort is matched once, in the cycle after its APB write. ABORT.DET for a packet
  // that detection has not taken is handled here, later ones go to the sequencer.
  assign pre_hit = abort_cmd && !abort_stage_det && input_active && (input_id == abort_id) &&
      !pre_ctrl.chan_done && !pre_aborted;
  assign desc_mark = abort_cmd && abort_stage_det && desc_find_hit && !desc_find_marked;
  assign mark_drain = abort_cmd && abort_stage_det && waiting_hit && !find_aborted;
  assign det_forward = abort_cmd && abort_stage_det && taken_hit && !find_aborted && det_open &&
      (find_entry == det_entry) && !det_ctrl.vec_done;

  assign pre_ctrl.abort = pre_hit;
  assign det_ctrl.abort = det_forward;
  assign det_ctrl.abort_id = abort_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_open    <= 1'b0;
      det_pending <= 1'b0;
    end else begin
      if (det_ctrl.head_take) det_open <= 1'b1;
      else if (det_ctrl.vec_done) det_open <= 1'b0;
      det_pending <= det_forward;
    end
  end

  always_ff @(posedge clk) begin
    if (det_ctrl.head_take) det_entry <= order_head_entry;
  end

  always_ff @(posedge clk) begin
    if (det_forward) det_pending_entry <= find_entry;
  end

  assign abort_acted = pre_hit || desc_mark || mark_drain || (det_pending && det_ctrl.abort_hit);
  assign abort_missed = (abort_cmd && !pre_hit && !desc_mark && !mark_drain && !det_forward) ||
      (det_pending && det_ctrl.abort_miss);

  // COMPLETION
  assign order_retire = cmpl.rec && cmpl.rec_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_count  <= '0;
      erasure_count <= '0;
    end else if (cmpl.rec) begin
      if (cmpl.rec_last) begin
        record_count  <= '0;
        erasure_count <= '0;
      end else begin
        record_count  <= record_count + 1'b1;
        erasure_count <= erasure_count + COUNT_W'(cmpl.rec_erasure);
      end
    end
  end

  assign cmpl_entry.pkt_id    = cmpl.rec_id;
  assign cmpl_entry.outcome   = retire_aborted ? OUTCOME_ABORTED : OUTCOME_OK;
  assign cmpl_entry.records   = record_count + 1'b1;
  assign cmpl_entry.erasures  = erasure_count + COUNT_W'(cmpl.rec_erasure);
  assign cmpl_entry.ill_count = retire_ill;

  assign cmpl_pop = cmpl_pop_cmd && !cmpl_empty;

  gmd_fifo #(
      .WIDTH($bits(cmpl_t)),
      .DEPTH(CMPL_DEPTH)
  ) u_cmpl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (order_retire),
      .push_data(cmpl_entry),
      .pop      (cmpl_pop),
      .head     (cmpl_head),
      .empty    (cmpl_empty),
      .full     (cmpl_full),
      .level    (cmpl_level)
  );

  // STATUS EVENTS
  always_comb begin
    status_set                = '0;
    status_set[ST_DESC_ERR]   = push_cmd && desc_illegal;
    status_set[ST_OVERFLOW]   = push_cmd && !desc_illegal && desc_full && !start;
    status_set[ST_ABORT_MISS] = abort_missed;
    status_set[ST_ABORTED]    = abort_acted;
    status_set[ST_CHAN_FRAME] = pre_ctrl.frame_err;
    status_set[ST_VEC_FRAME]  = det_ctrl.frame_err;
    status_set[ST_ILL]        = bank.retire && bank.retire_ill && !bank.retire_dropped;
  end

endmodule
