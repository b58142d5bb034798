// Bank proof harness: job control, ingest and state memory at 2 RX and 2 streams.
module gmd_formal_banks
  import gmd_pkg::*;
  import gmd_job_pkg::*;
  import gmd_formal_pkg::*;
#(
    parameter int unsigned NUM_RX = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_SUBCARRIERS = 2,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    // STREAMS
    input logic [AXIS_W-1:0] s_axis_chan_tdata,
    input logic              s_axis_chan_tvalid,
    input logic              s_axis_chan_tlast,

    // SEQUENCER STAND-IN
    input logic seq_take,
    input logic seq_done,
    input logic seq_release,
    input logic seq_release_bank,
    input logic seq_read,
    input logic seq_read_bank,
    input logic seq_abort_hit,
    input logic seq_abort_miss,
    input logic seq_frame_err,
    input logic seq_record,
    input logic seq_record_last,

    // STAND-IN CHOICES
    input logic pre_go,
    input logic pre_ill
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);

  // UNIT INTERFACES
  gmd_pre_ctrl_if pre_ctrl ();
  gmd_bank_if bank ();
  gmd_det_ctrl_if det_ctrl ();
  gmd_cmpl_if cmpl ();
  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) state_rd ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  chan_tready;
  logic                  pre_overflow;

  // DESIGN UNDER PROOF
  gmd_job_ctrl #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_job_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .pre_ctrl(pre_ctrl),
      .bank(bank),
      .det_ctrl(det_ctrl),
      .cmpl(cmpl)
  );

  gmd_chan_ingest #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_chan_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_chan_tdata(s_axis_chan_tdata),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(chan_tready),
      .s_axis_chan_tlast(s_axis_chan_tlast),
      .ctrl(pre_ctrl),
      .rows(rows)
  );

  gmd_state_mem #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_state_mem (
      .clk(clk),
      .rst_n(rst_n),
      .wr(state_wr),
      .bank(bank),
      .rd(state_rd)
  );

  // SEQUENCER CUT
  // The sequencer proof shows that it starts a packet only when job control offers a ready
  // head and it is idle, and that it reads and releases a bank only between the take of a
  // packet in that bank and the release. These are the stand-in's rules here, and packets
  // complete in order once their last vector is taken.
  logic             seq_active;
  logic [BANKS-1:0] drain_open;
  logic [      3:0] unretired;  // packets with every vector taken, completion not yet written

  assign det_ctrl.head_take = seq_take;
  assign det_ctrl.vec_done = seq_done;
  assign det_ctrl.bank_release = seq_release;
  assign det_ctrl.release_bank = seq_release_bank;
  assign det_ctrl.abort_hit = seq_abort_hit;
  assign det_ctrl.abort_miss = seq_abort_miss;
  assign det_ctrl.frame_err = seq_frame_err;
  assign det_ctrl.frame_err_id = '0;
  assign state_rd.req = seq_read;
  assign state_rd.bank = seq_read_bank;
  assign state_rd.sc = '0;
  assign state_rd.word = 1'b0;
  assign cmpl.rec = seq_record;
  assign cmpl.rec_id = '0;
  assign cmpl.rec_erasure = 1'b0;
  assign cmpl.rec_last = seq_record_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active <= 1'b0;
      drain_open <= '0;
      unretired  <= '0;
    end else begin
      unretired <= unretired + 4'(seq_done) - 4'(seq_record && seq_record_last);
      if (seq_take) seq_active <= 1'b1;
      else if (seq_done) seq_active <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (seq_release && seq_release_bank == 1'(b)) drain_open[b] <= 1'b0;
        if (seq_take && !det_ctrl.head_drain && det_ctrl.head_bank == 1'(b)) drain_open[b] <= 1'b1;
      end
    end
  end

  // CUT ARITHMETIC
  gmd_formal_pre u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .go(pre_go),
      .ill(pre_ill),
      .overflow(pre_overflow),
      .rows(rows),
      .state_wr(state_wr)
  );

  // ASSUMPTIONS
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
    assume (!seq_take || (det_ctrl.head_valid && det_ctrl.head_ready && !seq_active));
    assume (!seq_done || (seq_active && !seq_take));
    assume (!seq_release || drain_open[seq_release_bank]);
    assume (!seq_read || drain_open[seq_read_bank]);
    assume (!(seq_record && seq_record_last) || unretired != '0);
  end

  // DESCRIPTORS
  // The record proof assumes this of the order's head.
  head_desc_legal :
  assert property (@(posedge clk) !rst_n || !det_ctrl.head_take ||
                   desc_legal(det_ctrl.head_desc, NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));

  // BANK OWNERSHIP
  // The sequencer proof assumes that a ready head never names a bank still draining.
  ready_head_not_draining :
  assert property (@(posedge clk) !rst_n || !(det_ctrl.head_valid && det_ctrl.head_ready &&
                   !det_ctrl.head_drain && drain_open[det_ctrl.head_bank]));

  drain_window_is_draining :
  assert property (@(posedge clk) !rst_n || ((!drain_open[0] || bank.state[0] == BANK_DRAINING) &&
                   (!drain_open[1] || bank.state[1] == BANK_DRAINING)));

  // The stand-in holds as many subcarriers as preprocessing can have in flight.
  pre_slots_suffice :
  assert property (@(posedge clk) !rst_n || !pre_overflow);

  write_only_filling :
  assert property (@(posedge clk) !rst_n || !state_wr.valid || bank.squash[state_wr.bank] ||
                   bank.state[state_wr.bank] == BANK_FILLING);

  read_only_draining :
  assert property (@(posedge clk) !rst_n || !state_rd.req ||
                   bank.state[state_rd.bank] == BANK_DRAINING);

  // HELPER INVARIANTS
  // These tie the queues, the bank states, the ingest slots and the stand-in's subcarriers
  // together so that k-induction closes. Positions 0 to 7 are every place a subcarrier can
  // be between ingest and its retire event, ranked from the oldest (the retire event) up.
  localparam int unsigned POSITIONS = 8;

  logic [CMPL_DEPTH-1:0] entry_started;
  logic [CMPL_DEPTH-1:0] entry_waiting;
  logic [POSITIONS-1:0] pos_valid;
  logic [POSITIONS-1:0] pos_bank;
  logic [POSITIONS-1:0] pos_last;
  logic [POSITIONS-1:0][SC_W-1:0] pos_sc;
  logic [POSITIONS-1:0][2:0] pos_rank;
  logic emit_valid;

  assign entry_started = u_job_ctrl.u_order.is_started;
  assign entry_waiting = u_job_ctrl.u_order.is_started & u_job_ctrl.u_order.is_waiting;
  assign emit_valid = u_chan_ingest.emit_active || (|u_chan_ingest.e_valid) ||
      u_chan_ingest.row_valid;

  always_comb begin
    logic [1:0] pre_age;
    pos_valid[0] = bank.retire;
    pos_bank[0] = bank.retire_bank;
    pos_last[0] = bank.retire_last;
    pos_sc[0] = '0;
    pos_rank[0] = 3'd0;
    for (int k = 0; k < 4; k++) begin
      pos_valid[1+k] = u_pre.busy[k];
      pos_bank[1+k] = u_pre.slot_tag[k].bank;
      pos_last[1+k] = u_pre.slot_tag[k].last;
      pos_sc[1+k] = u_pre.slot_tag[k].sc;
      pre_age = 2'(k) - u_pre.head;
      pos_rank[1+k] = 3'd1 + 3'(pre_age);
    end
    pos_valid[5] = emit_valid;
    pos_bank[5] = u_chan_ingest.e_tag[0].bank;
    pos_last[5] = u_chan_ingest.e_tag[0].last;
    pos_sc[5] = u_chan_ingest.e_tag[0].sc;
    pos_rank[5] = 3'd5;
    for (int s = 0; s < 2; s++) begin
      pos_valid[6+s] = u_chan_ingest.slot_busy[s];
      pos_bank[6+s] = u_chan_ingest.slot_meta[s].bank;
      pos_last[6+s] = u_chan_ingest.slot_meta[s].last;
      pos_sc[6+s] = u_chan_ingest.slot_meta[s].sc;
      pos_rank[6+s] = (1'(s) == u_chan_ingest.rd_slot) ? 3'd6 : 3'd7;
    end
  end

  helper_desc_queue :
  assert property (@(posedge clk) !rst_n || (u_job_ctrl.u_desc_queue.level <= LEVEL_W'(DESC_DEPTH) &&
                   u_job_ctrl.u_desc_queue.wr_ptr == u_job_ctrl.u_desc_queue.rd_ptr +
                   ENTRY_W'(u_job_ctrl.u_desc_queue.level)));

  for (genvar i = 0; i < DESC_DEPTH; i++) begin : g_desc
    helper_desc_legal :
    assert property (@(posedge clk) !rst_n || !u_job_ctrl.u_desc_queue.slot_valid[i] ||
                     desc_legal(u_job_ctrl.u_desc_queue.slots[i], NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));
  end

  helper_order :
  assert property (@(posedge clk) !rst_n || (u_job_ctrl.u_order.started <= LEVEL_W'(CMPL_DEPTH) &&
                   u_job_ctrl.u_order.waiting <= u_job_ctrl.u_order.started &&
                   u_job_ctrl.u_order.wr_ptr == u_job_ctrl.u_order.rd_ptr +
                   ENTRY_W'(u_job_ctrl.u_order.started) &&
                   u_job_ctrl.u_order.take_ptr == u_job_ctrl.u_order.rd_ptr +
                   ENTRY_W'(u_job_ctrl.u_order.started - u_job_ctrl.u_order.waiting) &&
                   5'(u_job_ctrl.u_order.started - u_job_ctrl.u_order.waiting) ==
                   5'(unretired) + 5'(seq_active) &&
                   u_job_ctrl.det_open == seq_active));

  for (genvar i = 0; i < CMPL_DEPTH; i++) begin : g_entry
    helper_entry_legal :
    assert property (@(posedge clk) !rst_n || !entry_started[i] ||
                     desc_legal(u_job_ctrl.u_order.entries[i].desc, NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));

    // A waiting packet that is not a drain owns its bank.
    helper_entry_owns_bank :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] || u_job_ctrl.u_order.entries[i].drain ||
                     (!u_job_ctrl.u_order.entries[i].aborted &&
                     (bank.state[u_job_ctrl.u_order.entries[i].bank] == BANK_FILLING ||
                     bank.state[u_job_ctrl.u_order.entries[i].bank] == BANK_READY) &&
                     u_job_ctrl.u_banks.linked_entry[u_job_ctrl.u_order.entries[i].bank] == ENTRY_W'(i) &&
                     !u_job_ctrl.u_banks.discard[u_job_ctrl.u_order.entries[i].bank] &&
                     !bank.squash[u_job_ctrl.u_order.entries[i].bank] &&
                     !drain_open[u_job_ctrl.u_order.entries[i].bank]));

    helper_waiting_drain_aborted :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] ||
                     u_job_ctrl.u_order.entries[i].drain == u_job_ctrl.u_order.entries[i].aborted);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    helper_bank_flags :
    assert property (@(posedge clk) !rst_n || ((bank.state[b] != BANK_READY ||
                     !u_job_ctrl.u_banks.discard[b]) &&
                     (!bank.squash[b] || bank.state[b] == BANK_FILLING) &&
                     u_job_ctrl.u_banks.squash_age[b] <= 5'(2 * SC_PERIOD)));

    // Subcarriers in flight with their bank filling, as many as the stand-in and the retire
    // register hold.
    helper_inflight :
    assert property (@(posedge clk) !rst_n || u_job_ctrl.u_banks.inflight[b] ==
                     SC_CNT_W'($countones(pos_valid[4:0] & ~(pos_bank[4:0] ^ {5{1'(b)}}))) +
                     SC_CNT_W'(u_chan_ingest.row_valid && u_chan_ingest.row_last &&
                     u_chan_ingest.row_tag.bank == 1'(b)));
  end

  for (genvar k = 0; k < 4; k++) begin : g_pre_slot
    helper_pre_ring :
    assert property (@(posedge clk) !rst_n || ((u_pre.busy[u_pre.head] || !u_pre.word) &&
                     u_pre.busy[k] == (2'(2'(k) - u_pre.head) < 2'(u_pre.tail - u_pre.head) ||
                     (u_pre.head == u_pre.tail && u_pre.busy[u_pre.head]))));
  end

  // Input side
  helper_input :
  assert property (@(posedge clk) !rst_n || (u_job_ctrl.input_active == (u_chan_ingest.pkt_active ||
                   u_chan_ingest.chan_done) && (!u_job_ctrl.input_active ||
                   (u_chan_ingest.pkt_bank == u_job_ctrl.input_bank &&
                   bank.state[u_job_ctrl.input_bank] == BANK_FILLING &&
                   u_job_ctrl.u_banks.linked_entry[u_job_ctrl.input_bank] == u_job_ctrl.input_entry &&
                   u_chan_ingest.pkt_discard == bank.squash[u_job_ctrl.input_bank] &&
                   !u_job_ctrl.u_banks.input_done[u_job_ctrl.input_bank] &&
                   (u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].aborted ||
                   (entry_waiting[u_job_ctrl.input_entry] &&
                   u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].bank == u_job_ctrl.input_bank &&
                   !u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].drain))))));

  helper_ingest_idle :
  assert property (@(posedge clk) !rst_n || (!u_chan_ingest.pkt_active ? u_chan_ingest.row_count == '0 :
                   (!u_chan_ingest.noise_pending && !u_chan_ingest.noise_ready &&
                   !u_chan_ingest.u_whiten.busy && !u_chan_ingest.u_whiten.done &&
                   u_chan_ingest.sc_count < u_chan_ingest.pkt_num_sc &&
                   u_chan_ingest.pkt_num_sc <= SC_CNT_W'(MAX_SUBCARRIERS) &&
                   u_chan_ingest.pkt_num_rx != '0 &&
                   u_chan_ingest.pkt_num_rx <= STREAM_CNT_W'(NUM_RX) &&
                   STREAM_CNT_W'(u_chan_ingest.row_count) < u_chan_ingest.pkt_num_rx)));

  helper_ingest_noise :
  assert property (@(posedge clk) !rst_n || ((!u_chan_ingest.noise_ready || u_chan_ingest.noise_pending) &&
                   (!(u_chan_ingest.u_whiten.busy || u_chan_ingest.u_whiten.done) ||
                   (u_chan_ingest.noise_pending && !u_chan_ingest.noise_ready)) &&
                   (!u_chan_ingest.noise_pending || (pre_ctrl.head_valid &&
                   u_chan_ingest.next_pkt_id == pre_ctrl.head_desc.pkt_id &&
                   u_chan_ingest.next_num_rx == pre_ctrl.head_desc.num_rx &&
                   u_chan_ingest.next_num_streams == pre_ctrl.head_desc.num_streams &&
                   u_chan_ingest.next_drsd == (pre_ctrl.head_desc.mode == MODE_DRSD) &&
                   u_chan_ingest.next_num_sc == pre_ctrl.head_desc.num_sc))));

  helper_ingest_slots :
  assert property (@(posedge clk) !rst_n || ((u_chan_ingest.slot_busy[u_chan_ingest.rd_slot] ||
                   !u_chan_ingest.slot_busy[!u_chan_ingest.rd_slot]) &&
                   (!u_chan_ingest.slot_busy[!u_chan_ingest.rd_slot] ||
                   u_chan_ingest.slot_meta[u_chan_ingest.rd_slot].bank != u_chan_ingest.pkt_bank ||
                   u_chan_ingest.slot_meta[!u_chan_ingest.rd_slot].bank == u_chan_ingest.pkt_bank) &&
                   (u_chan_ingest.slot_ready & ~u_chan_ingest.slot_busy) == '0 &&
                   u_chan_ingest.wr_slot == (u_chan_ingest.rd_slot ^
                   ^u_chan_ingest.slot_busy ^ (u_chan_ingest.row_count != '0 && !u_chan_ingest.pkt_discard)) &&
                   (u_chan_ingest.row_count == '0 || !u_chan_ingest.pkt_active ||
                   u_chan_ingest.pkt_discard || (u_chan_ingest.slot_busy[u_chan_ingest.wr_slot] &&
                   !u_chan_ingest.slot_ready[u_chan_ingest.wr_slot] &&
                   u_chan_ingest.slot_meta[u_chan_ingest.wr_slot].bank == u_chan_ingest.pkt_bank)) &&
                   (!u_chan_ingest.a_valid || u_chan_ingest.slot_busy[u_chan_ingest.a_slot]) &&
                   (!u_chan_ingest.b_valid || u_chan_ingest.slot_busy[u_chan_ingest.b_slot]) &&
                   (!u_chan_ingest.c1_valid || (u_chan_ingest.slot_busy[u_chan_ingest.c1_slot] &&
                   !u_chan_ingest.slot_ready[u_chan_ingest.c1_slot])) &&
                   (!u_chan_ingest.c2_valid || (u_chan_ingest.slot_busy[u_chan_ingest.c2_slot] &&
                   !u_chan_ingest.slot_ready[u_chan_ingest.c2_slot])) &&
                   (!u_chan_ingest.c3_valid || (u_chan_ingest.slot_busy[u_chan_ingest.c3_slot] &&
                   !u_chan_ingest.slot_ready[u_chan_ingest.c3_slot]))));

  // A squashed bank keeps only a subcarrier that ingest had started to emit before the abort.
  helper_squash_ingest :
  assert property (@(posedge clk) !rst_n || ((!u_chan_ingest.slot_busy[0] ||
                   !bank.squash[u_chan_ingest.slot_meta[0].bank]) && (!u_chan_ingest.slot_busy[1] ||
                   !bank.squash[u_chan_ingest.slot_meta[1].bank]) && (!emit_valid ||
                   !bank.squash[u_chan_ingest.e_tag[0].bank] ||
                   u_job_ctrl.u_banks.squash_age[u_chan_ingest.e_tag[0].bank] < 5'(u_chan_ingest.gap))));

  // What ingest takes next for its bank comes after every subcarrier already in flight.
  for (genvar p = 0; p < POSITIONS; p++) begin : g_future
    helper_ingest_future :
    assert property (@(posedge clk) !rst_n || !u_chan_ingest.pkt_active || u_chan_ingest.pkt_discard ||
                     !pos_valid[p] || pos_bank[p] != u_chan_ingest.pkt_bank ||
                     (SC_CNT_W'(pos_sc[p]) < SC_CNT_W'(u_chan_ingest.sc_count) && !pos_last[p]) ||
                     (p >= 6 && 1'(p - 6) == u_chan_ingest.wr_slot && u_chan_ingest.row_count != '0 &&
                     SC_CNT_W'(pos_sc[p]) == SC_CNT_W'(u_chan_ingest.sc_count) &&
                     pos_last[p] == u_chan_ingest.sc_is_last));
  end

  // Subcarrier positions
  for (genvar p = 0; p < POSITIONS; p++) begin : g_position
    helper_position_filling :
    assert property (@(posedge clk) !rst_n || !pos_valid[p] || (bank.state[pos_bank[p]] == BANK_FILLING &&
                     pos_sc[p] < SC_W'(MAX_SUBCARRIERS)));

    for (genvar q = 0; q < POSITIONS; q++) begin : g_older
      if (p != q) begin : g_pair
        helper_position_order :
        assert property (@(posedge clk) !rst_n || !pos_valid[p] || !pos_valid[q] ||
                         pos_bank[p] != pos_bank[q] || pos_rank[p] != pos_rank[q] &&
                         (pos_rank[p] < pos_rank[q] || q == 0 || pos_sc[p] > pos_sc[q]) &&
                         (pos_rank[p] < pos_rank[q] || !pos_last[q] || bank.squash[pos_bank[q]]));
      end
    end
  end

  // REACHED EVENTS
  logic [BANKS-1:0] bank_drsd;  // mode of the packet that filled the bank
  logic [BANKS-1:0] seen_release;
  logic             seen_mmse;
  logic             seen_drsd;
  logic             seen_abort_pre;

  always_ff @(posedge clk) begin
    if (pre_ctrl.start) bank_drsd[pre_ctrl.start_bank] <= pre_ctrl.head_desc.mode == MODE_DRSD;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_release <= '0;
      seen_mmse <= 1'b0;
      seen_drsd <= 1'b0;
      seen_abort_pre <= 1'b0;
    end else begin
      if (seq_release) begin
        seen_release[seq_release_bank] <= 1'b1;
        if (bank_drsd[seq_release_bank]) seen_drsd <= 1'b1;
        else seen_mmse <= 1'b1;
      end
      if (pre_ctrl.abort) seen_abort_pre <= 1'b1;
    end
  end

  // One packet of each mode filled and drained, in both banks, and an ABORT.PRE.
  both_modes_both_banks_and_abort :
  cover property (@(posedge clk) rst_n && seen_mmse && seen_drsd && (&seen_release) &&
                  seen_abort_pre);

endmodule
