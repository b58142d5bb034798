// APB, queue, bank and chain invariants of gmd_job_ctrl, bound to every instance.
module gmd_job_ctrl_chk
  import gmd_pkg::*;
  import gmd_job_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pwrite,

    // QUEUES
    input logic [         LEVEL_W-1:0] desc_level,
    input logic [         LEVEL_W-1:0] started,
    input logic [$clog2(CMPL_DEPTH):0] cmpl_level,
    input logic                        cmpl_full,
    input logic                        start,
    input logic                        start_first,
    input logic                        any_free,
    input logic                        order_retire,
    input logic [        PKT_ID_W-1:0] retire_id,
    input desc_t                       start_desc,
    input cmpl_t                       cmpl_entry,

    // PUSH
    input logic  push_cmd,
    input logic  desc_illegal,
    input desc_t staged_desc,
    input logic  shaped_pair,  // PAIR of the queue entry a push would write

    // ABORTS
    input logic abort_cmd,
    input logic det_forward,
    input logic det_pending,
    input logic abort_acted,
    input logic abort_missed,
    input logic input_active,
    input logic input_retired,
    input logic input_bank,

    // BANKS
    input bank_state_e [BANKS-1:0] bank_state,
    input logic        [BANKS-1:0] bank_squash,
    input logic        [BANKS-1:0] bank_retained,

    // UNIT INTERFACES
    input logic                det_head_valid,
    input logic                det_head_ready,
    input logic                det_head_take,
    input logic                det_bank_release,
    input logic                det_release_bank,
    input logic                det_abort,
    input logic                det_abort_hit,
    input logic                det_abort_miss,
    input logic                bank_retire,
    input logic                bank_retire_bank,
    input logic                sc_issue,
    input logic                sc_issue_bank,
    input logic                cmpl_rec,
    input logic [PKT_ID_W-1:0] cmpl_rec_id,
    input logic                det_head_bank,
    input logic                det_head_drain,
    input desc_t               det_head_desc,

    // QUEUE AND BANK STATE
    input logic [   ENTRY_W-1:0]              desc_rd_ptr,
    input logic [   ENTRY_W-1:0]              desc_wr_ptr,
    input logic [   ENTRY_W-1:0]              order_rd_ptr,
    input logic [   ENTRY_W-1:0]              order_take_ptr,
    input logic [   ENTRY_W-1:0]              order_wr_ptr,
    input logic [   LEVEL_W-1:0]              order_waiting,
    input logic [CMPL_DEPTH-1:0]              entry_started,
    input logic [CMPL_DEPTH-1:0]              entry_not_taken,
    input logic [CMPL_DEPTH-1:0]              entry_bank,
    input logic [CMPL_DEPTH-1:0]              entry_drain,
    input logic [CMPL_DEPTH-1:0]              entry_aborted,
    input logic [CMPL_DEPTH-1:0]              entry_repass,
    input link_t [CMPL_DEPTH-1:0]             entry_link,
    input logic [DESC_DEPTH-1:0]              desc_valid,
    input link_t [DESC_DEPTH-1:0]             desc_link,
    input logic [     BANKS-1:0]              bank_discard,
    input logic [     BANKS-1:0][ENTRY_W-1:0] bank_entry,
    input logic [   ENTRY_W-1:0]              input_entry,

    // CHAINS
    input logic [CHAINS-1:0]                chain_open,
    input logic [CHAINS-1:0]                chain_released,
    input logic [CHAINS-1:0]                chain_end,
    input logic [CHAINS-1:0]                chain_started,
    input logic [CHAINS-1:0]                chain_bank,
    input logic [CHAINS-1:0][PKT_ID_W-1:0]  chain_name,
    input logic [CHAINS-1:0][QUEUED_W-1:0]  chain_queued,
    input logic [CHAINS-1:0][RUNNING_W-1:0] chain_running,
    input logic [CHAINS-1:0][RUNNING_W-1:0] chain_running_next,
    input logic [CHAINS-1:0]                chain_joined,
    input logic [CHAINS-1:0]                chain_taken,
    input logic [CHAINS-1:0]                chain_bank_hit,
    input logic [CHAINS-1:0]                chain_close
);

  // ARMING
  // Properties start only after an edge past the first has sampled rst_n low. At 0 ns the copy of
  // clk in one module can rise from its random start value while another's does not, so the first
  // edge sees start values that the rest of the block never clocked. Both initializers are needed.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;  // an edge came before this one
  logic reset_sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always_ff @(posedge clk) begin
    clocked <= 1'b1;
    if (clocked && !rst_n) reset_sampled <= 1'b1;
  end

  assign armed = rst_n && reset_sampled;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  // APB
  pready_low_after_reset :
  assert property (disable iff (1'b0) clocked && !rst_n |=> !pready);
  setup_then_access :
  assert property (psel && !penable |=> psel && penable);
  access_holds_until_ready :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ));
  slverr_only_in_access :
  assert property (pslverr |-> psel && penable && pready);

  // QUEUES
  desc_level_in_range :
  assert property (desc_level <= LEVEL_W'(DESC_DEPTH));
  started_in_range :
  assert property (started <= LEVEL_W'(CMPL_DEPTH));
  completion_reserved :
  assert property (
      (LEVEL_W + 1)'(started) + (LEVEL_W + 1)'(cmpl_level) <= (LEVEL_W + 1)'(CMPL_DEPTH));
  no_completion_overflow :
  assert property (cmpl_full |-> !order_retire);
  start_needs_free_bank :
  assert property (start_first |-> any_free);
  record_has_packet :
  assert property (cmpl_rec |-> started != '0);
  record_of_oldest_packet :
  assert property (cmpl_rec |-> cmpl_rec_id == retire_id);

  // RECORDS PER PACKET
  // Packets complete in the order they start, and each must report one record per vector,
  // erasures included.
  localparam int unsigned COUNT_QUEUE_W = $clog2(CMPL_DEPTH);

  logic [COUNT_W-1:0]       expected_records[CMPL_DEPTH];
  logic [COUNT_QUEUE_W-1:0] expected_head;
  logic [COUNT_QUEUE_W-1:0] expected_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head <= '0;
      expected_tail <= '0;
    end else begin
      if (start) begin
        expected_records[expected_tail] <= COUNT_W'(start_desc.num_sc) * COUNT_W'(start_desc.num_sym);
        expected_tail <= expected_tail + 1'b1;
      end
      if (order_retire) expected_head <= expected_head + 1'b1;
    end
  end

  completion_counts_every_vector :
  assert property (order_retire |-> cmpl_entry.records == expected_records[expected_head]
                   && cmpl_entry.erasures <= cmpl_entry.records);

  // ABORTS
  one_answer_per_abort :
  assert property ((abort_cmd && !det_forward) || det_pending |-> abort_acted != abort_missed);
  no_answer_without_abort :
  assert property (!abort_cmd && !det_pending |-> !abort_acted && !abort_missed);

  // BANKS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    free_goes_filling :
    assert property (bank_state[b] == BANK_FREE |=> bank_state[b] inside {BANK_FREE, BANK_FILLING});
    draining_entered_from_ready :
    assert property (bank_state[b] != BANK_DRAINING ##1 bank_state[b] == BANK_DRAINING |-> $past(
        bank_state[b]
    ) == BANK_READY);
    ready_entered_from_filling :
    assert property (bank_state[b] != BANK_READY ##1 bank_state[b] == BANK_READY && !bank_retained[b]
                     |-> $past(
        bank_state[b]
    ) == BANK_FILLING);
    retained_entered_from_draining :
    assert property (!bank_retained[b] ##1 bank_retained[b] |-> $past(
        bank_state[b]
    ) == BANK_DRAINING);
    draining_leaves_to_free_or_retained :
    assert property (bank_state[b] == BANK_DRAINING |=> bank_state[b] == BANK_DRAINING ||
                     bank_state[b] == BANK_FREE || bank_retained[b]);
    retained_only_ready :
    assert property (bank_retained[b] |-> bank_state[b] == BANK_READY);
    squash_only_while_filling :
    assert property (bank_squash[b] |-> bank_state[b] == BANK_FILLING);
  end

  input_bank_filling :
  assert property (input_active |-> bank_state[input_bank] == BANK_FILLING);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_flags
    ready_bank_not_discarded :
    assert property (bank_state[b] == BANK_READY |-> !bank_discard[b]);
  end

  // QUEUE POINTERS
  desc_pointers :
  assert property (desc_wr_ptr == desc_rd_ptr + ENTRY_W'(desc_level));
  order_pointers :
  assert property (order_waiting <= started && order_wr_ptr == order_rd_ptr + ENTRY_W'(started) &&
                   order_take_ptr == order_rd_ptr + ENTRY_W'(started - order_waiting));

  // BANK OWNERSHIP
  // A started packet that detection has not taken and that is not a drain owns its bank.
  logic [CMPL_DEPTH-1:0] entry_waiting;

  assign entry_waiting = entry_started & entry_not_taken;

  for (genvar i = 0; i < CMPL_DEPTH; i++) begin : g_entry
    waiting_entry_owns_bank :
    assert property (entry_waiting[i] && !entry_drain[i] && !entry_repass[i] |-> !entry_aborted[i] &&
                     bank_state[entry_bank[i]] inside {BANK_FILLING, BANK_READY} &&
                     bank_entry[entry_bank[i]] == ENTRY_W'(i) && !bank_discard[entry_bank[i]] &&
                     !bank_squash[entry_bank[i]]);
    waiting_aborted_is_drain :
    assert property (entry_waiting[i] && entry_aborted[i] |-> entry_drain[i]);
    released_drain_left_chain :
    assert property (entry_waiting[i] && entry_drain[i] && !entry_aborted[i] |-> !entry_link[i].member);
    waiting_repass_of_open_chain :
    assert property (entry_waiting[i] && entry_repass[i] && entry_link[i].member |->
                     chain_open[entry_link[i].slot] && !chain_released[entry_link[i].slot]);
  end

  input_entry_linked :
  assert property (input_active && !input_retired |-> bank_entry[input_bank] == input_entry &&
                   (entry_drain[input_entry] ||
                   (entry_waiting[input_entry] && entry_bank[input_entry] == input_bank &&
                   !entry_drain[input_entry])));

  // DRAIN WINDOWS
  // A bank's window runs from the take of a packet that is not a drain to the bank's release.
  logic [BANKS-1:0] drain_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (det_bank_release && det_release_bank == 1'(b)) drain_open[b] <= 1'b0;
        if (det_head_take && !det_head_drain && det_head_bank == 1'(b)) drain_open[b] <= 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_window
    drain_window_is_draining :
    assert property (drain_open[b] |-> bank_state[b] == BANK_DRAINING);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_access
    // Writes reach only a filling bank, reads only a draining one.
    no_write_while_read :
    assert property ((sc_issue && sc_issue_bank == 1'(b)) || (bank_retire && bank_retire_bank == 1'(b))
                     |-> !drain_open[b]);
    retained_bank_idle :
    assert property (bank_retained[b] |-> !drain_open[b] && !(sc_issue && sc_issue_bank == 1'(b)) &&
                     !(bank_retire && bank_retire_bank == 1'(b)));
  end

  ready_head_not_draining :
  assert property (det_head_valid && det_head_ready && !det_head_drain |-> !drain_open[det_head_bank]);

  // Descriptor rules of the build, written here apart from the RTL's check
  function automatic logic desc_legal(input desc_t desc);
    logic legal;
    legal = desc.num_streams != '0 && desc.num_streams <= STREAM_CNT_W'(NUM_STREAMS) &&
        desc.num_rx >= desc.num_streams && desc.num_rx <= STREAM_CNT_W'(NUM_RX) &&
        desc.num_sc != '0 && desc.num_sc <= SC_CNT_W'(MAX_SUBCARRIERS) && desc.num_sym != '0;
    if (desc.mode == MODE_DRSD && desc.num_streams > STREAM_CNT_W'(DRSD_MAX_STREAMS)) legal = 1'b0;
    if (desc.pair && (desc.mode == MODE_MMSE || desc.num_streams < STREAM_CNT_W'(2))) legal = 1'b0;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (STREAM_CNT_W'(s) < desc.num_streams) begin
        if (desc.qam[s] < QAM_4 || desc.qam[s] > QAM_1024) legal = 1'b0;
        if (desc.mode == MODE_DRSD && desc.qam[s] > QAM_64) legal = 1'b0;
      end
    end
    return legal;
  endfunction

  head_desc_legal :
  assert property (det_head_take |-> desc_legal(det_head_desc));

  // PAIR FORM
  // A repass runs in the bank of its chain's first pass and must keep that pass's form.
  logic [BANKS-1:0] bank_pair;
  logic [BANKS-1:0] bank_drsd;
  logic             first_take;
  logic             repass_take;

  assign first_take  = det_head_take && !det_head_drain && !det_head_desc.repass;
  assign repass_take = det_head_take && !det_head_drain && det_head_desc.repass;

  always_ff @(posedge clk) begin
    if (first_take) begin
      bank_pair[det_head_bank] <= det_head_desc.pair;
      bank_drsd[det_head_bank] <= det_head_desc.mode == MODE_DRSD;
    end
  end

  repass_keeps_form :
  assert property (repass_take |-> det_head_desc.pair == bank_pair[det_head_bank] &&
                   (det_head_desc.mode == MODE_DRSD) == bank_drsd[det_head_bank]);

  pair_refused_at_push :
  assert property (push_cmd && staged_desc.pair && !staged_desc.repass &&
                   (staged_desc.mode == MODE_MMSE || staged_desc.num_streams < STREAM_CNT_W'(2))
                   |-> desc_illegal);

  pair_pass_taken :
  cover property (first_take && det_head_desc.pair);

  pair_repass_taken :
  cover property (repass_take && det_head_desc.pair);

  pair_refused :
  cover property (push_cmd && desc_illegal && staged_desc.pair && !staged_desc.repass);

  repass_staged_pair_ignored :
  cover property (push_cmd && !desc_illegal && staged_desc.repass &&
                  staged_desc.pair != shaped_pair);

  // UNIT INTERFACES
  take_only_when_ready :
  assert property (det_head_take |-> det_head_valid && det_head_ready);
  release_only_draining :
  assert property (det_bank_release |-> bank_state[det_release_bank] == BANK_DRAINING);
  retire_only_filling :
  assert property (bank_retire |-> bank_state[bank_retire_bank] == BANK_FILLING);
  issue_only_filling :
  assert property (sc_issue |-> bank_state[sc_issue_bank] == BANK_FILLING);
  abort_answered :
  assert property (det_abort |=> det_abort_hit != det_abort_miss);
  no_unasked_answer :
  assert property (det_abort_hit || det_abort_miss |-> $past(det_abort));

  // CHAINS
  // Queued passes of a chain, counted in the descriptor queue and among started packets that
  // detection has not taken.
  function automatic logic [QUEUED_W-1:0] members(input logic [SLOT_W-1:0] slot,
                                                  input logic [DESC_DEPTH-1:0] queued_valid,
                                                  input link_t [DESC_DEPTH-1:0] queued_link,
                                                  input logic [CMPL_DEPTH-1:0] order_valid,
                                                  input link_t [CMPL_DEPTH-1:0] order_link);
    logic [QUEUED_W-1:0] total;
    total = '0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (queued_valid[i] && queued_link[i].member && queued_link[i].slot == slot) total += 1'b1;
    end
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      if (order_valid[i] && order_link[i].member && order_link[i].slot == slot) total += 1'b1;
    end
    return total;
  endfunction

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    queued_count_matches :
    assert property (chain_queued[c] == members(1'(c), desc_valid, desc_link, entry_waiting, entry_link));
    no_member_of_closed_slot :
    assert property (!chain_open[c] |-> chain_queued[c] == '0 && chain_running[c] == '0);
    queued_no_underflow :
    assert property (chain_taken[c] |-> chain_queued[c] != '0);
    queued_no_overflow :
    assert property (chain_joined[c] && chain_open[c] |-> chain_queued[c] < QUEUED_W'(DESC_DEPTH + CMPL_DEPTH));
    running_no_underflow :
    assert property (chain_bank_hit[c] |-> chain_running[c] != '0);
    one_pass_reads :
    assert property (chain_running[c] <= RUNNING_W'(1));
    running_bank_draining :
    assert property (chain_open[c] && chain_running[c] != '0 |-> chain_started[c] &&
                     bank_state[chain_bank[c]] == BANK_DRAINING);
    idle_chain_bank :
    assert property (chain_open[c] && chain_started[c] && chain_running[c] == '0 |->
                     !chain_released[c] && (bank_retained[chain_bank[c]] ||
                     bank_state[chain_bank[c]] inside {BANK_FILLING, BANK_READY}));
    released_chain_runs :
    assert property (chain_open[c] && chain_released[c] |-> chain_running[c] != '0);
    released_idle_chain_closes :
    assert property (chain_open[c] && chain_released[c] && chain_running_next[c] == '0 |=> !chain_open[c]);
    released_chain_has_no_queue :
    assert property (chain_open[c] && chain_released[c] |-> chain_queued[c] == '0);
    end_takes_no_repass :
    assert property (chain_open[c] && (chain_end[c] || chain_released[c]) |-> !chain_joined[c]);
    close_only_open :
    assert property (chain_close[c] |-> chain_open[c]);
  end

  one_chain_per_bank :
  assert property (!(chain_open[0] && chain_open[1] && chain_started[0] && chain_started[1] &&
                     chain_bank[0] == chain_bank[1]));
  chain_names_differ :
  assert property (chain_open[0] && chain_open[1] |-> chain_name[0] != chain_name[1]);

  for (genvar b = 0; b < BANKS; b++) begin : g_retained
    retained_bank_has_chain :
    assert property (bank_retained[b] |-> (chain_open[0] && chain_started[0] && chain_bank[0] == 1'(b) &&
                                           chain_running[0] == '0) ||
                                          (chain_open[1] && chain_started[1] && chain_bank[1] == 1'(b) &&
                                           chain_running[1] == '0));
  end

endmodule

bind gmd_job_ctrl gmd_job_ctrl_chk #(
    .NUM_RX(NUM_RX),
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
) u_job_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .paddr           (paddr),
    .pwrite          (pwrite),
    .desc_level      (desc_level),
    .started         (started),
    .cmpl_level      (cmpl_level),
    .cmpl_full       (cmpl_full),
    .start           (start),
    .start_first     (start_first),
    .any_free        (any_free),
    .order_retire    (order_retire),
    .retire_id       (retire_id),
    .start_desc      (desc_head),
    .cmpl_entry      (cmpl_entry),
    .push_cmd        (push_cmd),
    .desc_illegal    (desc_illegal),
    .staged_desc     (staged_desc),
    .shaped_pair     (shaped_desc.pair),
    .abort_cmd       (abort_cmd),
    .det_forward     (det_forward),
    .det_pending     (det_pending),
    .abort_acted     (abort_acted),
    .abort_missed    (abort_missed),
    .input_active    (input_active),
    .input_retired   (input_retired),
    .input_bank      (input_bank),
    .bank_state      (bank_state),
    .bank_squash     (bank_squash),
    .bank_retained   (bank_retained),
    .det_head_valid  (det_ctrl.head_valid),
    .det_head_ready  (det_ctrl.head_ready),
    .det_head_take   (det_ctrl.head_take),
    .det_bank_release(det_ctrl.bank_release),
    .det_release_bank(det_ctrl.release_bank),
    .det_abort       (det_ctrl.abort),
    .det_abort_hit   (det_ctrl.abort_hit),
    .det_abort_miss  (det_ctrl.abort_miss),
    .bank_retire     (bank.retire),
    .bank_retire_bank(bank.retire_bank),
    .sc_issue        (pre_ctrl.sc_issue),
    .sc_issue_bank   (pre_ctrl.sc_issue_bank),
    .cmpl_rec        (cmpl.rec),
    .cmpl_rec_id     (cmpl.rec_id),
    .det_head_bank   (det_ctrl.head_bank),
    .det_head_drain  (det_ctrl.head_drain),
    .det_head_desc   (det_ctrl.head_desc),
    .desc_rd_ptr     (u_desc_queue.rd_ptr),
    .desc_wr_ptr     (u_desc_queue.wr_ptr),
    .order_rd_ptr    (u_order.rd_ptr),
    .order_take_ptr  (u_order.take_ptr),
    .order_wr_ptr    (u_order.wr_ptr),
    .order_waiting   (u_order.waiting),
    .entry_started   (u_order.is_started),
    .entry_not_taken (u_order.is_waiting),
    .entry_bank      ({u_order.entries[7].bank, u_order.entries[6].bank, u_order.entries[5].bank,
                       u_order.entries[4].bank, u_order.entries[3].bank, u_order.entries[2].bank,
                       u_order.entries[1].bank, u_order.entries[0].bank}),
    .entry_drain     ({u_order.entries[7].drain, u_order.entries[6].drain, u_order.entries[5].drain,
                       u_order.entries[4].drain, u_order.entries[3].drain, u_order.entries[2].drain,
                       u_order.entries[1].drain, u_order.entries[0].drain}),
    .entry_aborted   ({u_order.entries[7].aborted, u_order.entries[6].aborted,
                       u_order.entries[5].aborted, u_order.entries[4].aborted,
                       u_order.entries[3].aborted, u_order.entries[2].aborted,
                       u_order.entries[1].aborted, u_order.entries[0].aborted}),
    .entry_repass    ({u_order.entries[7].desc.repass, u_order.entries[6].desc.repass,
                       u_order.entries[5].desc.repass, u_order.entries[4].desc.repass,
                       u_order.entries[3].desc.repass, u_order.entries[2].desc.repass,
                       u_order.entries[1].desc.repass, u_order.entries[0].desc.repass}),
    .entry_link      ({u_order.entries[7].link, u_order.entries[6].link, u_order.entries[5].link,
                       u_order.entries[4].link, u_order.entries[3].link, u_order.entries[2].link,
                       u_order.entries[1].link, u_order.entries[0].link}),
    .desc_valid      (u_desc_queue.slot_valid),
    .desc_link       ({u_desc_queue.slot_link[7], u_desc_queue.slot_link[6],
                       u_desc_queue.slot_link[5], u_desc_queue.slot_link[4],
                       u_desc_queue.slot_link[3], u_desc_queue.slot_link[2],
                       u_desc_queue.slot_link[1], u_desc_queue.slot_link[0]}),
    .bank_discard    (u_banks.discard),
    .bank_entry      ({u_banks.linked_entry[1], u_banks.linked_entry[0]}),
    .input_entry     (input_entry),
    .chain_open      ({u_chains.slots[1].open, u_chains.slots[0].open}),
    .chain_released  ({u_chains.slots[1].released, u_chains.slots[0].released}),
    .chain_end       ({u_chains.slots[1].end_queued, u_chains.slots[0].end_queued}),
    .chain_started   ({u_chains.slots[1].started, u_chains.slots[0].started}),
    .chain_bank      ({u_chains.slots[1].bank, u_chains.slots[0].bank}),
    .chain_name      ({u_chains.slots[1].name, u_chains.slots[0].name}),
    .chain_queued    ({u_chains.slots[1].queued, u_chains.slots[0].queued}),
    .chain_running   ({u_chains.slots[1].running, u_chains.slots[0].running}),
    .chain_running_next(u_chains.running_next),
    .chain_joined    (u_chains.joined),
    .chain_taken     (u_chains.taken),
    .chain_bank_hit  (u_chains.bank_hit),
    .chain_close     (u_chains.close)
);
