// Job control: descriptors, packet start, banks, chains, aborts, completions and status.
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
  logic                           release_cmd;
  logic        [    PKT_ID_W-1:0] release_id;
  logic        [    STATUS_W-1:0] status_set;

  // Descriptor queue
  logic                           desc_illegal;
  logic                           desc_push;
  desc_t                          desc_head;
  logic                           desc_head_mark;
  logic                           desc_head_drain;
  link_t                          desc_head_link;
  logic                           desc_empty;
  logic                           desc_full;
  logic        [     LEVEL_W-1:0] desc_level;
  logic                           desc_dup_hit;
  logic                           desc_find_hit;
  logic                           desc_find_marked;
  link_t                          desc_find_link;
  logic                           desc_find_repass;
  logic                           desc_mark;
  logic                           shape_illegal;
  logic                           prior_illegal;

  // Detection order
  logic                           start;
  logic                           start_first;
  logic                           start_repass;
  logic                           start_reserved;
  logic                           alloc_bank;
  logic        [     ENTRY_W-1:0] alloc_entry;
  logic                           order_head_valid;
  logic        [     ENTRY_W-1:0] order_head_entry;
  desc_t                          order_head_desc;
  logic                           order_head_bank;
  logic                           order_head_drain;
  link_t                          order_head_link;
  link_t                          order_head_link_kept;
  logic                           order_head_aborted_drain;
  logic                           drained_end;
  logic                           order_retire;
  logic        [     ENTRY_W-1:0] retire_entry;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads retire_id, to compare it with the assembler's rec_id.
  logic        [    PKT_ID_W-1:0] retire_id;
  // verilator lint_on UNUSEDSIGNAL
  logic                           retire_aborted;
  logic                           retire_drain;
  logic                           retire_retained;
  logic                           retire_prior_frame;
  logic                           retire_desc_repass;
  logic        [    SC_CNT_W-1:0] retire_ill;
  logic        [     LEVEL_W-1:0] started;
  logic                           order_dup_hit;
  logic                           waiting_hit;
  logic                           taken_hit;
  logic        [     ENTRY_W-1:0] find_entry;
  logic                           find_aborted;
  logic                           find_drain;
  logic                           find_bank;
  link_t                          find_link;
  logic                           find_repass;
  logic                           pre_aborted;
  link_t                          pre_link;
  logic                           mark_drain;
  logic                           ill_inc;
  logic        [     ENTRY_W-1:0] ill_entry;

  // Banks
  logic                           any_free;
  logic                           free_bank;
  bank_state_e [       BANKS-1:0] bank_state;
  logic        [       BANKS-1:0] bank_squash;
  logic        [       BANKS-1:0] bank_retained;
  logic                           bank_discard;
  logic                           bank_discard_bank;
  logic        [       BANKS-1:0] run_keep;  // KEEP of the pass taken into the bank
  logic        [       BANKS-1:0][ENTRY_W-1:0] run_entry;

  // Chains
  logic                           chain_err;
  desc_t                          shaped_desc;
  link_t                          push_link;
  logic        [      CHAINS-1:0] slot_bank;
  logic                           release_retain;
  logic                           release_hit;
  logic                           release_miss;
  logic                           abort_release;
  logic        [      SLOT_W-1:0] abort_slot;
  logic        [      CHAINS-1:0] release_mark;
  logic        [      CHAINS-1:0] chain_close;
  logic        [       BANKS-1:0] unretain;
  logic                           chain_discard;
  logic                           chain_discard_bank;
  logic        [  APB_DATA_W-1:0] chains_reg;

  // Packet in channel input
  logic                           input_active;
  logic                           input_retired;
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
      .release_cmd    (release_cmd),
      .release_id     (release_id),
      .status_set     (status_set),
      .chan_frame_id  (pre_ctrl.frame_err_id),
      .vec_frame_id   (det_ctrl.frame_err_id),
      .prior_frame_id (det_ctrl.prior_frame_err_id),
      .desc_level     (desc_level),
      .started_level  (started),
      .cmpl_level     (LEVEL_W'(cmpl_level)),
      .bank_state     (bank_state),
      .bank_squash    (bank_squash),
      .bank_retained  (bank_retained),
      .chains         (chains_reg),
      .cmpl_head      (cmpl_head),
      .cmpl_valid     (!cmpl_empty),
      .irq            (irq)
  );

  // DESCRIPTOR CHECK
  always_comb begin
    shape_illegal = 1'b0;
    if ((staged_desc.num_streams == '0) || (staged_desc.num_streams > STREAM_CNT_W'(NUM_STREAMS)))
      shape_illegal = 1'b1;
    if ((staged_desc.num_rx < staged_desc.num_streams) ||
        (staged_desc.num_rx > STREAM_CNT_W'(NUM_RX)))
      shape_illegal = 1'b1;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if ((STREAM_CNT_W'(s) < staged_desc.num_streams) &&
          ((staged_desc.qam[s] < QAM_4) || (staged_desc.qam[s] > QAM_1024)))
        shape_illegal = 1'b1;
    end
    if ((staged_desc.num_sc == '0) || (staged_desc.num_sc > SC_CNT_W'(MAX_SUBCARRIERS)))
      shape_illegal = 1'b1;

    // DRSD limits
    if (staged_desc.mode == MODE_DRSD) begin
      if (staged_desc.num_streams > STREAM_CNT_W'(DRSD_MAX_STREAMS)) shape_illegal = 1'b1;
      for (int s = 0; s < MAX_STREAMS; s++) begin
        if ((STREAM_CNT_W'(s) < staged_desc.num_streams) && (staged_desc.qam[s] > QAM_64))
          shape_illegal = 1'b1;
      end
    end

    // Pair form
    if (staged_desc.pair && ((staged_desc.mode == MODE_MMSE) ||
                             (staged_desc.num_streams < STREAM_CNT_W'(2))))
      shape_illegal = 1'b1;

    // Prior rule
    prior_illegal = staged_desc.prior && (staged_desc.llr_scale == '0);

    // A repass takes its shape from its chain
    desc_illegal = (shape_illegal && !staged_desc.repass) || (staged_desc.num_sym == '0) ||
        prior_illegal || chain_err || desc_dup_hit || order_dup_hit;
  end

  assign desc_push = push_cmd && !desc_illegal && (!desc_full || start);

  // CHAIN SLOTS
  gmd_job_chains u_chains (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_desc     (staged_desc),
      .chain_err     (chain_err),
      .shaped_desc   (shaped_desc),
      .push_link     (push_link),
      .push          (desc_push),
      .start         (start_first),
      .start_link    (desc_head_link),
      .start_bank    (free_bank),
      .slot_bank     (slot_bank),
      .take          (det_ctrl.head_take),
      .take_drain    (order_head_drain),
      .take_link     (order_head_link),
      .drained_end   (drained_end),
      .drained_end_slot(order_head_link_kept.slot),
      .release_valid (det_ctrl.bank_release),
      .release_bank  (det_ctrl.release_bank),
      .release_keep  (run_keep[det_ctrl.release_bank]),
      .release_retain(release_retain),
      .release_cmd   (release_cmd),
      .release_id    (release_id),
      .release_hit   (release_hit),
      .release_miss  (release_miss),
      .abort_release (abort_release),
      .abort_slot    (abort_slot),
      .release_mark  (release_mark),
      .close         (chain_close),
      .bank_state    (bank_state),
      .bank_retained (bank_retained),
      .unretain      (unretain),
      .discard       (chain_discard),
      .discard_bank  (chain_discard_bank),
      .chains_reg    (chains_reg)
  );

  // DESCRIPTOR QUEUE
  gmd_job_desc_queue u_desc_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (desc_push),
      .push_desc  (shaped_desc),
      .push_link  (push_link),
      .pop        (start),
      .head_desc  (desc_head),
      .head_link  (desc_head_link),
      .head_mark  (desc_head_mark),
      .head_drain (desc_head_drain),
      .empty      (desc_empty),
      .full       (desc_full),
      .level      (desc_level),
      .dup_id     (staged_desc.pkt_id),
      .dup_hit    (desc_dup_hit),
      .find_id    (abort_id),
      .find_hit   (desc_find_hit),
      .find_marked(desc_find_marked),
      .find_link  (desc_find_link),
      .find_repass(desc_find_repass),
      .mark       (desc_mark),
      .release_mark(release_mark)
  );

  // PACKET START
  // A repass needs neither a bank nor a noise beat, and ingest never sees it.
  assign start_reserved =
      (LEVEL_W + 1)'(started) + (LEVEL_W + 1)'(cmpl_level) < (LEVEL_W + 1)'(CMPL_DEPTH);
  assign start_first = !desc_empty && !desc_head.repass && any_free && pre_ctrl.noise_ready &&
      start_reserved;
  assign start_repass = !desc_empty && desc_head.repass && start_reserved;
  assign start = start_first || start_repass;
  assign alloc_bank = desc_head.repass ? slot_bank[desc_head_link.slot] : free_bank;

  assign pre_ctrl.head_valid = !desc_empty && !desc_head.repass;
  assign pre_ctrl.head_desc = desc_head;
  assign pre_ctrl.start = start_first;
  assign pre_ctrl.start_bank = free_bank;
  assign pre_ctrl.start_floor = reg_floor;
  assign pre_ctrl.start_ill_shift = ill_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_active <= 1'b0;
    end else if (start_first) begin
      input_active <= 1'b1;
    end else if (pre_ctrl.chan_done) begin
      input_active <= 1'b0;
    end
  end

  // A drain can complete while its channel stream still arrives, and an ABORT.PRE must then miss.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_retired <= 1'b0;
    end else if (start_first) begin
      input_retired <= 1'b0;
    end else if (input_active && order_retire && (retire_entry == input_entry)) begin
      input_retired <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_first) begin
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
      .alloc_bank    (alloc_bank),
      .alloc_drain   (desc_head_drain),
      .alloc_aborted (desc_head_mark),
      .alloc_link    (desc_head_link),
      .alloc_entry   (alloc_entry),
      .head_valid    (order_head_valid),
      .head_entry    (order_head_entry),
      .head_desc     (order_head_desc),
      .head_bank     (order_head_bank),
      .head_drain    (order_head_drain),
      .head_link     (order_head_link),
      .head_link_kept(order_head_link_kept),
      .head_aborted_drain(order_head_aborted_drain),
      .take          (det_ctrl.head_take),
      .retire        (order_retire),
      .retire_entry  (retire_entry),
      .retire_id     (retire_id),
      .retire_aborted(retire_aborted),
      .retire_drain  (retire_drain),
      .retire_retained(retire_retained),
      .retire_prior_frame(retire_prior_frame),
      .retire_repass (retire_desc_repass),
      .retire_ill    (retire_ill),
      .started       (started),
      .dup_id        (staged_desc.pkt_id),
      .dup_hit       (order_dup_hit),
      .find_id       (abort_id),
      .waiting_hit   (waiting_hit),
      .taken_hit     (taken_hit),
      .find_entry    (find_entry),
      .find_aborted  (find_aborted),
      .find_drain    (find_drain),
      .find_bank     (find_bank),
      .find_link     (find_link),
      .find_repass   (find_repass),
      .mark_drain    (mark_drain),
      .mark_pre      (pre_hit),
      .pre_entry     (input_entry),
      .pre_aborted   (pre_aborted),
      .pre_link      (pre_link),
      .mark_aborted  (det_pending && det_ctrl.abort_hit),
      .det_entry     (det_pending_entry),
      .ill_inc       (ill_inc),
      .ill_entry     (ill_entry),
      .mark_retained (det_ctrl.bank_release && release_retain),
      .retained_entry(run_entry[det_ctrl.release_bank]),
      .mark_prior_frame(det_ctrl.prior_frame_err),
      .prior_frame_entry(det_entry),
      .release_mark  (release_mark)
  );

  assign det_ctrl.head_valid = order_head_valid;
  assign det_ctrl.head_desc  = order_head_desc;
  assign det_ctrl.head_bank  = order_head_bank;
  assign det_ctrl.head_drain = order_head_drain;
  assign det_ctrl.head_ready = order_head_drain || ((bank_state[order_head_bank] == BANK_READY) &&
      (bank_retained[order_head_bank] == order_head_desc.repass));

  // BANKS
  gmd_job_banks u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_first),
      .start_bank    (free_bank),
      .start_entry   (alloc_entry),
      .start_discard (desc_head_drain),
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
      .discard_set   (bank_discard),
      .discard_bank  (bank_discard_bank),
      .take          (det_ctrl.head_take && !order_head_drain),
      .take_bank     (order_head_bank),
      .release_valid (det_ctrl.bank_release),
      .release_bank  (det_ctrl.release_bank),
      .release_retain(release_retain),
      .unretain      (unretain),
      .entry_retire  (order_retire),
      .entry_retired (retire_entry),
      .ill_inc       (ill_inc),
      .ill_entry     (ill_entry),
      .state         (bank_state),
      .squash        (bank_squash),
      .retained      (bank_retained)
  );

  assign bank.state = bank_state;
  assign bank.squash = bank_squash;

  // Taking the drain of a pass without KEEP releases its chain. Only drains made by aborts count,
  // because a pass drained by a release has already left its chain.
  assign drained_end = det_ctrl.head_take && order_head_aborted_drain && order_head_link_kept.member &&
      !order_head_desc.keep;

  // An ABORT.DET drain of a repass or of a packet that a release already drained leaves the bank
  // alone, because the bank belongs to its chain or has already been handed on.
  assign bank_discard = (mark_drain && !find_repass && !find_drain) || chain_discard;
  assign bank_discard_bank = chain_discard ? chain_discard_bank : find_bank;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (det_ctrl.head_take && !order_head_drain && (order_head_bank == b[0])) begin
        run_keep[b]  <= order_head_desc.keep;
        run_entry[b] <= order_head_entry;
      end
    end
  end

  // ABORT
  // An abort is matched once, in the cycle after its APB write. ABORT.DET for a packet
  // that detection has not taken is handled here, later ones go to the sequencer.
  assign pre_hit = abort_cmd && !abort_stage_det && input_active && !input_retired &&
      (input_id == abort_id) && !pre_ctrl.chan_done && !pre_aborted;
  assign desc_mark = abort_cmd && abort_stage_det && desc_find_hit && !desc_find_marked;
  assign mark_drain = abort_cmd && abort_stage_det && waiting_hit && !find_aborted;
  assign det_forward = abort_cmd && abort_stage_det && taken_hit && !find_aborted && det_open &&
      (find_entry == det_entry) && !det_ctrl.vec_done;

  // An abort that acts on a chain's first pass before detection takes it releases the chain.
  always_comb begin
    abort_release = 1'b0;
    abort_slot    = '0;
    if (pre_hit && pre_link.member) begin
      abort_release = 1'b1;
      abort_slot    = pre_link.slot;
    end
    if (desc_mark && desc_find_link.member && !desc_find_repass) begin
      abort_release = 1'b1;
      abort_slot    = desc_find_link.slot;
    end
    if (mark_drain && find_link.member && !find_repass) begin
      abort_release = 1'b1;
      abort_slot    = find_link.slot;
    end
  end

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
  assign cmpl_entry.outcome   = retire_aborted ? OUTCOME_ABORTED :
      retire_drain ? OUTCOME_DRAINED : OUTCOME_OK;
  assign cmpl_entry.records   = record_count + 1'b1;
  assign cmpl_entry.erasures  = erasure_count + COUNT_W'(cmpl.rec_erasure);
  assign cmpl_entry.ill_count = retire_ill;
  assign cmpl_entry.retained  = retire_retained;
  assign cmpl_entry.repass    = retire_desc_repass;
  assign cmpl_entry.prior_frame = retire_prior_frame;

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
    status_set[ST_PRIOR_FRAME] = det_ctrl.prior_frame_err;
    status_set[ST_CHAIN_ERR]  = push_cmd && chain_err;
    status_set[ST_RELEASED]   = release_hit;
    status_set[ST_RELEASE_MISS] = release_miss;
    status_set[ST_CHAIN_CLOSED] = |chain_close;
  end

endmodule
