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
    input logic seq_prior_frame_err,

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
  assign det_ctrl.prior_frame_err = seq_prior_frame_err;
  assign det_ctrl.prior_frame_err_id = '0;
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
    assume (!seq_prior_frame_err || seq_active);
  end

`ifdef COVER_STIMULUS
  // The chain cover task keeps packets at one vector and the sequencer side quiet, which keeps
  // the search for its traces within the time of the proof.
  always_comb begin
    assume (pstrb == 4'hf && pprot == '0);
    assume (!(psel && pwrite && paddr[APB_ADDR_W-1:2] == 10'h006) ||
            (pwdata[10:0] == 11'd1 && pwdata[27:16] == 12'd1));
    assume (!(psel && pwrite && paddr[APB_ADDR_W-1:2] == 10'h004) ||
            (pwdata[19:16] == 4'd1 && pwdata[23:20] != '0 && pwdata[23:20] <= 4'd2 &&
             pwdata[31:24] != '0));
    assume (!seq_abort_hit && !seq_abort_miss && !seq_frame_err && !seq_prior_frame_err);
  end
`endif

  // DESCRIPTORS
  // The record proof assumes this of the order's head.
  head_desc_legal :
  assert property (@(posedge clk) !rst_n || !det_ctrl.head_take ||
                   desc_legal(det_ctrl.head_desc, NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));

  // The sequencer proof assumes that the head stays until it is taken.
  logic  head_held;
  desc_t head_desc_q;
  logic  head_bank_q;

  always_ff @(posedge clk) begin
    head_held <= rst_n && det_ctrl.head_valid && !seq_take;
    head_desc_q <= det_ctrl.head_desc;
    head_bank_q <= det_ctrl.head_bank;
  end

  head_held_until_take :
  assert property (@(posedge clk) !rst_n || !head_held || (det_ctrl.head_valid &&
                   det_ctrl.head_desc == head_desc_q && det_ctrl.head_bank == head_bank_q));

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

  // CHAINS
  logic [CHAINS-1:0]               chain_open;
  logic [CHAINS-1:0]               chain_released;
  logic [CHAINS-1:0]               chain_end;
  logic [CHAINS-1:0]               chain_started;
  logic [CHAINS-1:0]               chain_bank;
  logic [CHAINS-1:0][PKT_ID_W-1:0] chain_name;
  logic [CHAINS-1:0][LEVEL_W:0]    chain_queued;
  logic [CHAINS-1:0][LEVEL_W-1:0]  chain_running;
  logic [BANKS-1:0]                bank_retained;
  logic [BANKS-1:0]                drain_keep;  // KEEP of the pass in the drain window

  desc_t [CHAINS-1:0] chain_shape;  // the chain's shape as a descriptor of one symbol

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      chain_shape[c] = '0;
      chain_shape[c].mode = u_job_ctrl.u_chains.slots[c].mode;
      chain_shape[c].pair = u_job_ctrl.u_chains.slots[c].pair;
      chain_shape[c].num_streams = u_job_ctrl.u_chains.slots[c].num_streams;
      chain_shape[c].num_rx = u_job_ctrl.u_chains.slots[c].num_rx;
      chain_shape[c].qam = u_job_ctrl.u_chains.slots[c].qam;
      chain_shape[c].num_sc = u_job_ctrl.u_chains.slots[c].num_sc;
      chain_shape[c].num_sym = SYM_W'(1);
      chain_open[c]     = u_job_ctrl.u_chains.slots[c].open;
      chain_released[c] = u_job_ctrl.u_chains.slots[c].released;
      chain_end[c]      = u_job_ctrl.u_chains.slots[c].end_queued;
      chain_started[c]  = u_job_ctrl.u_chains.slots[c].started;
      chain_bank[c]     = u_job_ctrl.u_chains.slots[c].bank;
      chain_name[c]     = u_job_ctrl.u_chains.slots[c].name;
      chain_queued[c]   = (LEVEL_W + 1)'(u_job_ctrl.u_chains.slots[c].queued);
      chain_running[c]  = LEVEL_W'(u_job_ctrl.u_chains.slots[c].running);
    end
  end

  assign bank_retained = u_job_ctrl.u_banks.retained;

  always_ff @(posedge clk) begin
    if (seq_take && !det_ctrl.head_drain) drain_keep[det_ctrl.head_bank] <= det_ctrl.head_desc.keep;
  end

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

    // A waiting first pass that is not a drain owns its bank.
    helper_entry_owns_bank :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] || u_job_ctrl.u_order.entries[i].drain ||
                     u_job_ctrl.u_order.entries[i].desc.repass ||
                     (!u_job_ctrl.u_order.entries[i].aborted &&
                     (bank.state[u_job_ctrl.u_order.entries[i].bank] == BANK_FILLING ||
                     bank.state[u_job_ctrl.u_order.entries[i].bank] == BANK_READY) &&
                     !bank_retained[u_job_ctrl.u_order.entries[i].bank] &&
                     u_job_ctrl.u_banks.linked_entry[u_job_ctrl.u_order.entries[i].bank] == ENTRY_W'(i) &&
                     !u_job_ctrl.u_banks.discard[u_job_ctrl.u_order.entries[i].bank] &&
                     !bank.squash[u_job_ctrl.u_order.entries[i].bank] &&
                     !drain_open[u_job_ctrl.u_order.entries[i].bank] &&
                     (!chain_open[0] || !chain_started[0] || chain_bank[0] != u_job_ctrl.u_order.entries[i].bank ||
                     (u_job_ctrl.u_order.entries[i].link.member && u_job_ctrl.u_order.entries[i].link.slot == 1'b0)) &&
                     (!chain_open[1] || !chain_started[1] || chain_bank[1] != u_job_ctrl.u_order.entries[i].bank ||
                     (u_job_ctrl.u_order.entries[i].link.member && u_job_ctrl.u_order.entries[i].link.slot == 1'b1))));

    // A waiting drain was aborted or turned out of its chain by a release.
    helper_waiting_drain :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] ||
                     ((!u_job_ctrl.u_order.entries[i].aborted || u_job_ctrl.u_order.entries[i].drain) &&
                     !(u_job_ctrl.u_order.entries[i].aborted && !u_job_ctrl.u_order.entries[i].desc.repass &&
                     u_job_ctrl.u_order.entries[i].link.member) &&
                     (u_job_ctrl.u_order.entries[i].link.member ? (u_job_ctrl.u_order.entries[i].desc.repass ||
                     u_job_ctrl.u_order.entries[i].desc.keep) : (u_job_ctrl.u_order.entries[i].drain ||
                     !(u_job_ctrl.u_order.entries[i].desc.repass || u_job_ctrl.u_order.entries[i].desc.keep))) &&
                     (!u_job_ctrl.u_order.entries[i].drain || u_job_ctrl.u_order.entries[i].aborted ||
                     (!u_job_ctrl.u_order.entries[i].link.member &&
                     (u_job_ctrl.u_order.entries[i].desc.repass || u_job_ctrl.u_order.entries[i].desc.keep)))));

    // A waiting pass of a chain: the chain is open and not released, a first pass started it
    // in its own bank, and a repass follows the chain's bank.
    helper_waiting_member :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] || !u_job_ctrl.u_order.entries[i].link.member ||
                     (chain_open[u_job_ctrl.u_order.entries[i].link.slot] &&
                     !chain_released[u_job_ctrl.u_order.entries[i].link.slot] &&
                     chain_started[u_job_ctrl.u_order.entries[i].link.slot] &&
                     (u_job_ctrl.u_order.entries[i].desc.repass || u_job_ctrl.u_order.entries[i].desc.keep) &&
                     (u_job_ctrl.u_order.entries[i].drain || u_job_ctrl.u_order.entries[i].bank ==
                     chain_bank[u_job_ctrl.u_order.entries[i].link.slot])));

    // A waiting repass that is not a drain finds its chain's bank retained, still filling or
    // ready for the first pass, or draining for an earlier pass.
    helper_waiting_repass :
    assert property (@(posedge clk) !rst_n || !entry_waiting[i] || u_job_ctrl.u_order.entries[i].drain ||
                     !u_job_ctrl.u_order.entries[i].desc.repass ||
                     (u_job_ctrl.u_order.entries[i].link.member && !u_job_ctrl.u_order.entries[i].aborted &&
                     bank.state[u_job_ctrl.u_order.entries[i].bank] != BANK_FREE &&
                     !bank.squash[u_job_ctrl.u_order.entries[i].bank]));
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
  // A drain can complete before ingest has taken its last channel beat, and a repass can
  // then take its entry in the detection order.
  logic input_retired;

  always_ff @(posedge clk) begin
    if (!rst_n || u_job_ctrl.start_first) input_retired <= 1'b0;
    else if (u_job_ctrl.input_active && cmpl.rec && cmpl.rec_last &&
             u_job_ctrl.u_order.rd_ptr == u_job_ctrl.input_entry)
      input_retired <= 1'b1;
  end

  // An abort never acts on a packet that has completed, as a drain can while ingest still
  // takes its channel stream.
  abort_pre_only_outstanding :
  assert property (@(posedge clk) !rst_n || !pre_ctrl.abort || !input_retired);

  helper_input_retired :
  assert property (@(posedge clk) !rst_n || !u_job_ctrl.input_active ||
                   u_job_ctrl.input_retired == input_retired);

  helper_input :
  assert property (@(posedge clk) !rst_n || (u_job_ctrl.input_active == (u_chan_ingest.pkt_active ||
                   u_chan_ingest.chan_done) && (!u_job_ctrl.input_active ||
                   (u_chan_ingest.pkt_bank == u_job_ctrl.input_bank &&
                   bank.state[u_job_ctrl.input_bank] == BANK_FILLING &&
                   u_job_ctrl.u_banks.linked_entry[u_job_ctrl.input_bank] == u_job_ctrl.input_entry &&
                   u_chan_ingest.pkt_discard == bank.squash[u_job_ctrl.input_bank] &&
                   !u_job_ctrl.u_banks.input_done[u_job_ctrl.input_bank] &&
                   (input_retired || (entry_started[u_job_ctrl.input_entry] &&
                   (u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].aborted ||
                   u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].drain ||
                   (entry_waiting[u_job_ctrl.input_entry] &&
                   u_job_ctrl.u_order.entries[u_job_ctrl.input_entry].bank == u_job_ctrl.input_bank))))))));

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

  // CHAIN RULES
  // Passes counted from the queues. A pass belongs to the chain its link names until a
  // release of the chain turns it into a drain. The end of a chain is in the detection order
  // when a pass of it without KEEP waits there or runs.
  logic [CHAINS-1:0][LEVEL_W:0]   queued_passes;
  logic [CHAINS-1:0]              end_in_order;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      queued_passes[c] = '0;
      end_in_order[c] = chain_started[c] && drain_open[chain_bank[c]] &&
          !drain_keep[chain_bank[c]];
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (u_job_ctrl.u_desc_queue.slot_valid[i] && u_job_ctrl.u_desc_queue.slot_link[i].member &&
            u_job_ctrl.u_desc_queue.slot_link[i].slot == 1'(c))
          queued_passes[c] = queued_passes[c] + 1'b1;
      end
      for (int i = 0; i < CMPL_DEPTH; i++) begin
        if (entry_waiting[i] && u_job_ctrl.u_order.entries[i].link.member &&
            u_job_ctrl.u_order.entries[i].link.slot == 1'(c)) begin
          queued_passes[c] = queued_passes[c] + 1'b1;
          if (!u_job_ctrl.u_order.entries[i].desc.keep) end_in_order[c] = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_retained
    retained_not_written :
    assert property (@(posedge clk) !rst_n || !state_wr.valid || state_wr.bank != 1'(b) ||
                     !bank_retained[b]);

    retained_not_read :
    assert property (@(posedge clk) !rst_n || !state_rd.req || state_rd.bank != 1'(b) ||
                     !bank_retained[b]);

    // A closed chain holds no bank.
    retained_has_chain :
    assert property (@(posedge clk) !rst_n || !bank_retained[b] ||
                     (chain_open[0] && chain_started[0] && !chain_released[0] &&
                     chain_bank[0] == 1'(b)) || (chain_open[1] && chain_started[1] &&
                     !chain_released[1] && chain_bank[1] == 1'(b)));
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    // A free bank has no chain.
    chain_bank_held :
    assert property (@(posedge clk) !rst_n || !(chain_open[c] && chain_started[c]) ||
                     bank.state[chain_bank[c]] != BANK_FREE);

    released_chain_running :
    assert property (@(posedge clk) !rst_n || !(chain_open[c] && chain_released[c]) ||
                     chain_running[c] != '0);

    chain_queued_exact :
    assert property (@(posedge clk) !rst_n || chain_queued[c] == queued_passes[c]);

    chain_running_exact :
    assert property (@(posedge clk) !rst_n || chain_running[c] == LEVEL_W'(chain_open[c] &&
                     chain_started[c] && drain_open[chain_bank[c]]));

    closed_chain_empty :
    assert property (@(posedge clk) !rst_n || chain_open[c] || (chain_queued[c] == '0 &&
                     chain_running[c] == '0));
  end

  // Chain helpers
  // For a first pass in descriptor slot i, a chain blocks it when the chain is open and not
  // released, its first pass is ahead of slot i and no pass without KEEP of it is ahead.
  logic [CHAINS-1:0][DESC_DEPTH-1:0] chain_blocks;
  logic [CHAINS-1:0][LEVEL_W-1:0]    first_in_queue;  // first passes of the chain still queued
  logic [CHAINS-1:0]                 end_waiting;  // a pass without KEEP is queued or waits

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      first_in_queue[c] = '0;
      end_waiting[c] = 1'b0;
      for (int i = 0; i < CMPL_DEPTH; i++) begin
        if (entry_waiting[i] && u_job_ctrl.u_order.entries[i].link.member &&
            u_job_ctrl.u_order.entries[i].link.slot == 1'(c) && !u_job_ctrl.u_order.entries[i].desc.keep)
          end_waiting[c] = 1'b1;
      end
      for (int j = 0; j < DESC_DEPTH; j++) begin
        if (u_job_ctrl.u_desc_queue.slot_valid[j] && u_job_ctrl.u_desc_queue.slot_link[j].member &&
            u_job_ctrl.u_desc_queue.slot_link[j].slot == 1'(c)) begin
          if (!u_job_ctrl.u_desc_queue.slots[j].repass) first_in_queue[c] = first_in_queue[c] + 1'b1;
          if (!u_job_ctrl.u_desc_queue.slots[j].keep) end_waiting[c] = 1'b1;
        end
      end
      for (int i = 0; i < DESC_DEPTH; i++) begin
        logic first_ahead;
        logic end_ahead;
        first_ahead = chain_started[c];
        end_ahead = end_in_order[c];
        for (int j = 0; j < DESC_DEPTH; j++) begin
          if (u_job_ctrl.u_desc_queue.slot_valid[j] && u_job_ctrl.u_desc_queue.slot_link[j].member &&
              u_job_ctrl.u_desc_queue.slot_link[j].slot == 1'(c) &&
              ENTRY_W'(ENTRY_W'(j) - u_job_ctrl.u_desc_queue.rd_ptr) <
              ENTRY_W'(ENTRY_W'(i) - u_job_ctrl.u_desc_queue.rd_ptr)) begin
            if (!u_job_ctrl.u_desc_queue.slots[j].repass) first_ahead = 1'b1;
            if (!u_job_ctrl.u_desc_queue.slots[j].keep) end_ahead = 1'b1;
          end
        end
        chain_blocks[c][i] = chain_open[c] && !chain_released[c] && first_ahead && !end_ahead;
      end
    end
  end

  // A pass without KEEP is the last pass of its chain, and the first pass leads it.
  logic [CHAINS-1:0] end_not_last;
  logic [CHAINS-1:0] first_not_leading;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      logic seen_end;
      logic seen_first;
      seen_end = chain_started[c] && drain_open[chain_bank[c]] && !drain_keep[chain_bank[c]];
      seen_first = chain_started[c];
      end_not_last[c] = 1'b0;
      first_not_leading[c] = 1'b0;
      for (int k = 0; k < CMPL_DEPTH; k++) begin
        int unsigned i;
        i = (int'(u_job_ctrl.u_order.take_ptr) + k) % CMPL_DEPTH;
        if (entry_waiting[i] && u_job_ctrl.u_order.entries[i].link.member &&
            u_job_ctrl.u_order.entries[i].link.slot == 1'(c)) begin
          if (seen_end) end_not_last[c] = 1'b1;
          if (!seen_first) first_not_leading[c] = 1'b1;
          if (!u_job_ctrl.u_order.entries[i].desc.keep) seen_end = 1'b1;
        end
      end
      for (int k = 0; k < DESC_DEPTH; k++) begin
        int unsigned j;
        j = (int'(u_job_ctrl.u_desc_queue.rd_ptr) + k) % DESC_DEPTH;
        if (u_job_ctrl.u_desc_queue.slot_valid[j] && u_job_ctrl.u_desc_queue.slot_link[j].member &&
            u_job_ctrl.u_desc_queue.slot_link[j].slot == 1'(c)) begin
          if (seen_end) end_not_last[c] = 1'b1;
          if (u_job_ctrl.u_desc_queue.slots[j].repass != seen_first) first_not_leading[c] = 1'b1;
          seen_first = 1'b1;
          if (!u_job_ctrl.u_desc_queue.slots[j].keep) seen_end = 1'b1;
        end
      end
    end
  end

  helper_run_keep :
  assert property (@(posedge clk) !rst_n || ((!drain_open[0] || drain_keep[0] == u_job_ctrl.run_keep[0]) &&
                   (!drain_open[1] || drain_keep[1] == u_job_ctrl.run_keep[1])));

  helper_end_last :
  assert property (@(posedge clk) !rst_n || end_not_last == '0);

  helper_first_leads :
  assert property (@(posedge clk) !rst_n || first_not_leading == '0);

  // Outstanding packet IDs are unique, and one that names an open chain is its first pass.
  localparam int unsigned HELD = DESC_DEPTH + CMPL_DEPTH;

  logic [HELD-1:0]               held_valid;
  logic [HELD-1:0][PKT_ID_W-1:0] held_id;
  logic [HELD-1:0]               held_first_of;  // a first pass linked to its chain
  logic [HELD-1:0]               held_slot;
  logic                          ids_clash;
  logic                          name_clash;

  always_comb begin
    for (int j = 0; j < DESC_DEPTH; j++) begin
      held_valid[j] = u_job_ctrl.u_desc_queue.slot_valid[j];
      held_id[j] = u_job_ctrl.u_desc_queue.slots[j].pkt_id;
      held_first_of[j] = u_job_ctrl.u_desc_queue.slot_link[j].member &&
          !u_job_ctrl.u_desc_queue.slots[j].repass;
      held_slot[j] = u_job_ctrl.u_desc_queue.slot_link[j].slot;
    end
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      held_valid[DESC_DEPTH+i] = entry_started[i];
      held_id[DESC_DEPTH+i] = u_job_ctrl.u_order.entries[i].desc.pkt_id;
      held_first_of[DESC_DEPTH+i] = u_job_ctrl.u_order.entries[i].link.member &&
          !u_job_ctrl.u_order.entries[i].desc.repass;
      held_slot[DESC_DEPTH+i] = u_job_ctrl.u_order.entries[i].link.slot;
    end
    ids_clash = 1'b0;
    name_clash = 1'b0;
    for (int p = 0; p < HELD; p++) begin
      for (int q = p + 1; q < HELD; q++)
        if (held_valid[p] && held_valid[q] && held_id[p] == held_id[q]) ids_clash = 1'b1;
      for (int c = 0; c < CHAINS; c++)
        if (held_valid[p] && chain_open[c] && held_id[p] == chain_name[c] &&
            !(held_first_of[p] && held_slot[p] == 1'(c)))
          name_clash = 1'b1;
    end
  end

  helper_ids_unique :
  assert property (@(posedge clk) !rst_n || (!ids_clash && !name_clash));

  for (genvar i = 0; i < DESC_DEPTH; i++) begin : g_desc_chain
    helper_first_pass_way_out :
    assert property (@(posedge clk) !rst_n || !u_job_ctrl.u_desc_queue.slot_valid[i] ||
                     u_job_ctrl.u_desc_queue.slots[i].repass ||
                     !(chain_blocks[0][i] && chain_blocks[1][i]));

    // A queued pass of a chain stays linked to it until a release drains it.
    helper_queued_link :
    assert property (@(posedge clk) !rst_n || !u_job_ctrl.u_desc_queue.slot_valid[i] ||
                     (!(u_job_ctrl.u_desc_queue.slot_released[i] &&
                     u_job_ctrl.u_desc_queue.slot_link[i].member) &&
                     !(u_job_ctrl.u_desc_queue.slot_mark[i] && !u_job_ctrl.u_desc_queue.slots[i].repass &&
                     u_job_ctrl.u_desc_queue.slot_link[i].member) &&
                     (u_job_ctrl.u_desc_queue.slot_released[i] ||
                     u_job_ctrl.u_desc_queue.slot_link[i].member) ==
                     (u_job_ctrl.u_desc_queue.slots[i].repass || u_job_ctrl.u_desc_queue.slots[i].keep)));

    helper_queued_member :
    assert property (@(posedge clk) !rst_n || !u_job_ctrl.u_desc_queue.slot_valid[i] ||
                     !u_job_ctrl.u_desc_queue.slot_link[i].member ||
                     (chain_open[u_job_ctrl.u_desc_queue.slot_link[i].slot] &&
                     !chain_released[u_job_ctrl.u_desc_queue.slot_link[i].slot] &&
                     (u_job_ctrl.u_desc_queue.slots[i].repass || u_job_ctrl.u_desc_queue.slots[i].keep) &&
                     (u_job_ctrl.u_desc_queue.slots[i].repass ||
                     !chain_started[u_job_ctrl.u_desc_queue.slot_link[i].slot])));
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain_helper
    helper_chain_shape :
    assert property (@(posedge clk) !rst_n || !chain_open[c] || desc_legal(chain_shape[c], NUM_RX,
                     NUM_STREAMS, MAX_SUBCARRIERS));

    // Until its first pass is taken, the chain's bank is linked to that pass.
    helper_chain_first_bank :
    assert property (@(posedge clk) !rst_n || !chain_open[c] || !chain_started[c] ||
                     bank.state[chain_bank[c]] == BANK_DRAINING || bank_retained[chain_bank[c]] ||
                     ((bank.state[chain_bank[c]] != BANK_FILLING || u_job_ctrl.u_banks.linked[chain_bank[c]]) &&
                     entry_waiting[u_job_ctrl.u_banks.linked_entry[chain_bank[c]]] &&
                     u_job_ctrl.u_order.entries[u_job_ctrl.u_banks.linked_entry[chain_bank[c]]].link.member &&
                     u_job_ctrl.u_order.entries[u_job_ctrl.u_banks.linked_entry[chain_bank[c]]].link.slot == 1'(c) &&
                     !u_job_ctrl.u_order.entries[u_job_ctrl.u_banks.linked_entry[chain_bank[c]]].desc.repass));

    helper_chain_closed :
    assert property (@(posedge clk) !rst_n || chain_open[c] || (!chain_released[c] &&
                     !chain_end[c] && !chain_started[c]));

    // The one first pass of an open chain is either still queued or has started it.
    helper_chain_first :
    assert property (@(posedge clk) !rst_n ||
                     first_in_queue[c] == LEVEL_W'(chain_open[c] && !chain_started[c]));

    helper_chain_end :
    assert property (@(posedge clk) !rst_n || !chain_open[c] ||
                     ((!(end_waiting[c] || end_in_order[c]) || chain_end[c]) &&
                     (!chain_end[c] || end_waiting[c] || end_in_order[c] || chain_released[c])));

    helper_chain_bank :
    assert property (@(posedge clk) !rst_n || !chain_open[c] || !chain_started[c] ||
                     (chain_running[c] <= LEVEL_W'(1) && !bank.squash[chain_bank[c]] &&
                     !u_job_ctrl.u_banks.discard[chain_bank[c]] &&
                     (!bank_retained[chain_bank[c]] || (bank.state[chain_bank[c]] == BANK_READY &&
                     !chain_released[c] && !drain_open[chain_bank[c]] &&
                     !u_job_ctrl.u_banks.discard[chain_bank[c]]))));
  end

  one_chain_per_bank :
  assert property (@(posedge clk) !rst_n || !(chain_open[0] && chain_open[1] && chain_started[0] &&
                   chain_started[1] && chain_bank[0] == chain_bank[1]));

  // A first pass at the head of the descriptor queue waits for a bank. Some bank must be
  // one that the passes already in the detection order will free, which is what the refusal
  // rule for first passes buys. A chain is stuck when only software can free its bank.
  logic [CHAINS-1:0] chain_stuck;

  always_comb begin
    for (int c = 0; c < CHAINS; c++)
      chain_stuck[c] = chain_open[c] && chain_started[c] && !chain_released[c] && !end_in_order[c];
  end

  first_pass_head_not_stuck :
  assert property (@(posedge clk) !rst_n || u_job_ctrl.desc_empty ||
                   u_job_ctrl.desc_head.repass || !(&chain_stuck));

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
`ifdef BANK_COVERS
  both_modes_both_banks_and_abort :
  cover property (@(posedge clk) rst_n && seen_mmse && seen_drsd && (&seen_release) &&
                  seen_abort_pre);
`endif

`ifdef CHAIN_COVERS
  // CHAIN EVENTS
  logic release_slot;

  assign release_slot = u_job_ctrl.u_chains.release_slot;

  chain_opened :
  cover property (@(posedge clk) rst_n && chain_open[0] && chain_open[1]);

  repass_on_retained_bank :
  cover property (@(posedge clk) rst_n && seq_take && !det_ctrl.head_drain &&
                  det_ctrl.head_desc.repass);

  release_with_queued_pass :
  cover property (@(posedge clk) rst_n && u_job_ctrl.u_chains.release_hit &&
                  chain_queued[release_slot] != '0);

  release_with_running_pass :
  cover property (@(posedge clk) rst_n && u_job_ctrl.u_chains.release_hit &&
                  chain_running[release_slot] != '0);

  refused_with_two_chains :
  cover property (@(posedge clk) rst_n && u_job_ctrl.push_cmd && u_job_ctrl.u_chains.chain_err &&
                  !u_job_ctrl.u_chains.name_hit && !u_job_ctrl.staged_desc.repass &&
                  chain_open[0] && chain_open[1]);
`endif

endmodule
