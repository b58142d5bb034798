// Port-level and detection-path invariants of gmd_top, bound to the top.
module gmd_top_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::VEC_PERIOD;
#(
    parameter int unsigned CREDITS = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pready,
    input logic                  s_axis_chan_tready,
    input logic                  s_axis_vec_tvalid,
    input logic                  s_axis_vec_tready,
    input logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input logic                  s_axis_prior_tvalid,
    input logic                  s_axis_prior_tready,
    input logic                  s_axis_prior_tlast,
    input logic [LLR_BEAT_W-1:0] m_axis_llr_tdata,
    input logic [ LLR_LANES-1:0] m_axis_llr_tkeep,
    input logic [   TUSER_W-1:0] m_axis_llr_tuser,
    input logic                  m_axis_llr_tvalid,
    input logic                  m_axis_llr_tready,
    input logic                  m_axis_llr_tlast,
    input logic                  irq,

    // DETECTION ORDER
    input logic                  det_head_take,
    input logic                  det_head_valid,
    input desc_t                 det_head_desc,

    // DETECTION PORTS
    input logic                  mmse_vec_valid,
    input logic                  mmse_vec_half,
    input logic                  mmse_rec_valid,
    input logic                  mmse_rec_half,
    input logic                  drsd_vec_valid,
    input logic                  drsd_vec_half,
    input vec_tag_t              drsd_vec_tag,
    input logic                  drsd_rec_valid,
    input logic                  drsd_rec_half,
    input vec_tag_t              drsd_rec_tag,

    // JOB CONTROL AND INGEST
    input bank_state_e [BANKS-1:0]      bank_state,
    input logic        [BANKS-1:0]      bank_squash,
    input logic        [BANKS-1:0]      bank_input_done,
    input logic        [BANKS-1:0][4:0] squash_age,
    input logic                         input_active,
    input logic                         input_bank,
    input logic                         pkt_active,
    input logic                         pkt_bank,
    input logic                         pkt_discard,
    input logic                         chan_done,
    input logic        [      1:0]      slot_busy,
    input logic        [      1:0]      slot_bank,
    input logic                         row_valid,
    input logic                         row_bank,
    input logic                         noise_pending,
    input logic        [ PKT_ID_W-1:0]  next_pkt_id,
    input logic        [STREAM_CNT_W-1:0] next_num_rx,
    input logic        [STREAM_CNT_W-1:0] next_num_streams,
    input logic                         next_drsd,
    input logic        [ SC_CNT_W-1:0]  next_num_sc,
    input logic                         queue_head_valid,
    input desc_t                        queue_head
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

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned DRSD_QUEUE = 2 * CREDITS;  // more than the DRSD vectors the credits let in
  localparam int unsigned QUEUE_W = $clog2(DRSD_QUEUE);
  localparam int unsigned PKT_QUEUE = 64;  // packets with every vector taken and a record owed
  localparam int unsigned PKT_QUEUE_W = $clog2(PKT_QUEUE);
  localparam int unsigned TAKE_QUEUE = 2 * CREDITS;  // more than the output buffer's credits
  localparam int unsigned TAKE_QUEUE_W = $clog2(TAKE_QUEUE);
  // A taken vector's record has left within this many cycles of its take when tready was
  // high throughout: the 4-stream DRSD path's 83 cycles to the first beat, one more beat,
  // and a margin for the output register. A pair record of 3 or 4 streams takes 14 cycles more,
  // from the 4-cycle rotation step and the pair candidate generator's 18 + 3 cycles in place of 8.
  localparam int unsigned PROGRESS_BOUND = 88;
  localparam int unsigned PAIR_PROGRESS_BOUND = 102;

  typedef struct packed {
    logic [PKT_ID_W-1:0] pkt_id;
    logic [SYM_W-1:0]    sym;
    logic [SC_W-1:0]     sc;
  } vec_pos_t;

  logic                    vec_take;
  logic                    llr_take;
  logic                    in_record;  // a record's first beat has been taken
  logic                    seen_record;
  llr_user_t               user;
  llr_user_t               prev_user;
  logic      [COUNT_W-1:0] vectors;
  logic      [COUNT_W-1:0] records;

  logic                    drsd_vec_first;
  logic                    drsd_rec_end;
  logic      [COUNT_W-1:0] mmse_open;  // vectors on det without their demapper record yet
  logic      [COUNT_W-1:0] drsd_open;
  logic      [QUEUE_W-1:0] drsd_head;
  logic      [QUEUE_W-1:0] drsd_tail;
  vec_pos_t                drsd_queue[DRSD_QUEUE];
  vec_pos_t                drsd_rec_pos;

  typedef struct packed {
    logic [PKT_ID_W-1:0] pkt_id;
    logic [COUNT_W-1:0]  vectors;
  } pkt_count_t;

  logic                         in_packet;  // vectors of the started packet still to take
  logic       [ PKT_ID_W-1:0]   in_pkt_id;
  logic       [  COUNT_W-1:0]   in_expected;
  logic       [  COUNT_W-1:0]   in_taken;
  logic                         in_packet_end;
  pkt_count_t                   pkt_queue      [PKT_QUEUE];
  logic       [PKT_QUEUE_W-1:0] pkt_head;
  logic       [PKT_QUEUE_W-1:0] pkt_tail;
  logic       [  COUNT_W-1:0]   pkt_pending;
  logic       [  COUNT_W-1:0]   out_records;  // records of the packet now leaving
  logic                         rec_end;
  logic                         packet_rec_end;

  logic       [  COUNT_W-1:0]   cycle;
  logic       [  COUNT_W-1:0]   ready_from;  // first cycle of the current run of tready high
  logic       [  COUNT_W-1:0]   take_cycle     [TAKE_QUEUE];
  logic                         take_pair      [TAKE_QUEUE];
  logic                         in_pair;  // the started packet is a DRSD pair packet
  logic       [TAKE_QUEUE_W-1:0] take_head;
  logic       [TAKE_QUEUE_W-1:0] take_tail;
  logic                         oldest_waiting;
  logic       [  COUNT_W-1:0]   oldest_take;

  assign vec_take = s_axis_vec_tvalid && s_axis_vec_tready;
  assign llr_take = m_axis_llr_tvalid && m_axis_llr_tready;
  assign user = llr_user_t'(m_axis_llr_tuser);

  // RECORD TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
      seen_record <= 1'b0;
      prev_user <= '0;
      vectors <= '0;
      records <= '0;
    end else begin
      if (vec_take) vectors <= vectors + 1'b1;
      if (llr_take) begin
        in_record <= !m_axis_llr_tlast;
        if (m_axis_llr_tlast) begin
          records <= records + 1'b1;
          seen_record <= 1'b1;
          prev_user <= user;
        end
      end
    end
  end

  // RECORDS PER PACKET
  // Vectors are counted from the descriptor that the sequencer starts, records from tuser.
  assign in_packet_end = vec_take && in_packet && in_taken + 1'b1 == in_expected;
  assign rec_end = llr_take && m_axis_llr_tlast;
  assign packet_rec_end = rec_end && user.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      in_pair     <= 1'b0;
      pkt_head    <= '0;
      pkt_tail    <= '0;
      pkt_pending <= '0;
      out_records <= '0;
    end else begin
      if (det_head_take) begin
        in_packet <= 1'b1;
        in_pkt_id <= det_head_desc.pkt_id;
        in_pair <= det_head_desc.mode == MODE_DRSD && det_head_desc.pair;
        in_expected <= COUNT_W'(det_head_desc.num_sc) * COUNT_W'(det_head_desc.num_sym);
        in_taken <= '0;
      end else if (vec_take) begin
        in_taken <= in_taken + 1'b1;
        if (in_packet_end) in_packet <= 1'b0;
      end
      if (in_packet_end) begin
        pkt_queue[pkt_tail] <= '{pkt_id: in_pkt_id, vectors: in_taken + 1'b1};
        pkt_tail <= pkt_tail + 1'b1;
      end
      if (packet_rec_end) pkt_head <= pkt_head + 1'b1;
      pkt_pending <= pkt_pending + COUNT_W'(in_packet_end) - COUNT_W'(packet_rec_end);
      if (rec_end) out_records <= user.last ? '0 : out_records + 1'b1;
    end
  end

  vector_in_started_packet :
  assert property (@(posedge clk) disable iff (!armed) vec_take |-> in_packet);

  packet_queue_in_range :
  assert property (@(posedge clk) disable iff (!armed) pkt_pending < COUNT_W'(PKT_QUEUE));

  // At the last record of every packet, that packet's vectors must all be taken and must
  // number exactly its records, so a lost or repeated record stops the test there.
  records_per_packet :
  assert property (@(posedge clk) disable iff (!armed)
                   packet_rec_end |-> pkt_pending != '0
                   && user.pkt_id == pkt_queue[pkt_head].pkt_id
                   && out_records + 1'b1 == pkt_queue[pkt_head].vectors);

  // PROGRESS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      ready_from <= '0;
      take_head <= '0;
      take_tail <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (!m_axis_llr_tready) ready_from <= cycle + 1'b1;
      if (vec_take) begin
        take_cycle[take_tail] <= cycle;
        take_pair[take_tail] <= in_pair;
        take_tail <= take_tail + 1'b1;
      end
      if (rec_end) take_head <= take_head + 1'b1;
    end
  end

  assign oldest_waiting = vectors != records;
  assign oldest_take = take_cycle[take_head];

  take_queue_in_range :
  assert property (@(posedge clk) disable iff (!armed) vectors - records < COUNT_W'(TAKE_QUEUE));

  record_within_bound :
  assert property (@(posedge clk) disable iff (!armed)
                   oldest_waiting && oldest_take >= ready_from
                   |-> cycle - oldest_take <= COUNT_W'(take_pair[take_head] ?
                                                       PAIR_PROGRESS_BOUND : PROGRESS_BOUND));

  // DETECTION PATHS
  assign drsd_vec_first = drsd_vec_valid && !drsd_vec_half;
  assign drsd_rec_end = drsd_rec_valid && drsd_rec_half;
  assign drsd_rec_pos = '{pkt_id: drsd_rec_tag.pkt_id, sym: drsd_rec_tag.sym, sc: drsd_rec_tag.sc};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mmse_open <= '0;
      drsd_open <= '0;
      drsd_head <= '0;
      drsd_tail <= '0;
    end else begin
      mmse_open <= mmse_open + COUNT_W'(mmse_vec_valid && !mmse_vec_half) -
          COUNT_W'(mmse_rec_valid && mmse_rec_half);
      drsd_open <= drsd_open + COUNT_W'(drsd_vec_first) - COUNT_W'(drsd_rec_end);
      if (drsd_vec_first) begin
        drsd_queue[drsd_tail] <= '{pkt_id: drsd_vec_tag.pkt_id, sym: drsd_vec_tag.sym,
                                   sc: drsd_vec_tag.sc};
        drsd_tail <= drsd_tail + 1'b1;
      end
      if (drsd_rec_end) drsd_head <= drsd_head + 1'b1;
    end
  end

  drsd_vector_rate :
  assert property (@(posedge clk) disable iff (!armed)
                   drsd_vec_first |=> !drsd_vec_first [* VEC_PERIOD - 1]);

  drsd_record_has_vector :
  assert property (@(posedge clk) disable iff (!armed) drsd_rec_end |-> drsd_open != '0);

  drsd_records_in_vector_order :
  assert property (@(posedge clk) disable iff (!armed)
                   drsd_rec_end |-> drsd_rec_pos == drsd_queue[drsd_head]);

  drsd_queue_in_range :
  assert property (@(posedge clk) disable iff (!armed) drsd_open < COUNT_W'(DRSD_QUEUE));

  mmse_record_has_vector :
  assert property (@(posedge clk) disable iff (!armed)
                   mmse_rec_valid && mmse_rec_half |-> mmse_open != '0);

  // The sequencer feeds one path at a time, so the MMSE and DRSD datapaths never hold
  // records at once.
  one_datapath_busy :
  assert property (@(posedge clk) disable iff (!armed) mmse_open == '0 || drsd_open == '0);

  drsd_record_seen :
  cover property (@(posedge clk) disable iff (!armed) drsd_rec_end);

  mmse_after_drsd :
  cover property (@(posedge clk) disable iff (!armed)
                  mmse_vec_valid && !mmse_vec_half && $past(drsd_rec_end, 8));

  // RESET
  // The outputs must already be low at the first edge that samples rst_n low, because a
  // transfer taken at that edge would be taken by logic in reset.
  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !s_axis_chan_tready && !s_axis_vec_tready
                                  && !pready && !m_axis_llr_tvalid && !irq && !s_axis_prior_tready);

  // They stay low for RESET_LATENCY cycles after rst_n rises, while the inverter is still in reset.
  logic [RESET_LATENCY-1:0] reset_seen;  // bit i: rst_n was low i + 1 edges ago

  always_ff @(posedge clk) reset_seen <= RESET_LATENCY'({reset_seen, !rst_n});

  quiet_after_reset :
  assert property (@(posedge clk) armed && |reset_seen |-> !s_axis_chan_tready && !s_axis_vec_tready
                                  && !pready && !m_axis_llr_tvalid && !irq && !s_axis_prior_tready);

  // PRIOR STREAM
  logic prior_pass_seen;  // a packet with PRIOR has been at the head since reset

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_pass_seen <= 1'b0;
    end else if (det_head_valid && det_head_desc.prior) begin
      prior_pass_seen <= 1'b1;
    end
  end

  // The upstream holds an offered prior beat until it is taken.
  prior_held :
  assert property (@(posedge clk) disable iff (!armed)
                   s_axis_prior_tvalid && !s_axis_prior_tready |=> s_axis_prior_tvalid
                   && $stable(s_axis_prior_tdata) && $stable(s_axis_prior_tlast));

  // No prior beat is taken after reset before a packet with PRIOR reaches the head.
  prior_needs_pass :
  assert property (@(posedge clk) disable iff (!armed)
                   s_axis_prior_tvalid && s_axis_prior_tready |-> prior_pass_seen);

  prior_taken_seen :
  cover property (@(posedge clk) disable iff (!armed) s_axis_prior_tvalid && s_axis_prior_tready);

  // OUTPUT HANDSHAKE
  llr_held :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
                   && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));

  // BEAT SHAPE
  keep_from_lane_zero :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid |-> m_axis_llr_tkeep[0]
                   && ((m_axis_llr_tkeep & (m_axis_llr_tkeep + 1'b1)) == '0));

  full_first_beat :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && !m_axis_llr_tlast |-> &m_axis_llr_tkeep && !in_record);

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    unused_lane_zero :
    assert property (@(posedge clk) disable iff (!armed)
                     m_axis_llr_tvalid && !m_axis_llr_tkeep[lane]
                     |-> m_axis_llr_tdata[lane*LLR_W+:LLR_W] == '0);
  end

  second_beat_same_user :
  assert property (@(posedge clk) disable iff (!armed)
                   llr_take && !m_axis_llr_tlast |=> !m_axis_llr_tvalid
                   || $stable(
      m_axis_llr_tuser
  ));

  // RECORD ORDER
  // One record per vector, never ahead of its vector, and the records of a packet are
  // contiguous and step through subcarriers before symbols.
  no_record_before_vector :
  assert property (@(posedge clk) disable iff (!armed)
                   llr_take && m_axis_llr_tlast |-> records < vectors);

  first_at_origin :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && user.first |-> user.sym == '0 && user.sc == '0);

  first_after_reset :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && !seen_record |-> user.first);

  packet_starts_after_last :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && !in_record && seen_record
                   |-> user.first == prev_user.last);

  packet_contiguous :
  assert property (@(posedge clk) disable iff (!armed)
                   m_axis_llr_tvalid && !in_record && seen_record && !prev_user.last
                   |-> user.pkt_id == prev_user.pkt_id
                   && ((user.sym == prev_user.sym && user.sc == prev_user.sc + 1'b1)
                   || (user.sym == prev_user.sym + 1'b1 && user.sc == '0)));

  // INPUT SIDE
  // Job control's packet in channel input is ingest's, and a squashed bank keeps no ingest
  // slot and sees rows only from an emission begun before the abort.
  input_matches_ingest :
  assert property (@(posedge clk) disable iff (!armed) input_active == (pkt_active || chan_done) &&
                   (!input_active || (pkt_bank == input_bank && pkt_discard == bank_squash[input_bank] &&
                   bank_state[input_bank] == BANK_FILLING && !bank_input_done[input_bank])));

  for (genvar s = 0; s < 2; s++) begin : g_slot
    squashed_bank_no_slot :
    assert property (@(posedge clk) disable iff (!armed) slot_busy[s] |-> !bank_squash[slot_bank[s]]);
  end

  // Ingest keeps the fields of the queue head whose noise beat it took, and that head stays
  // until the packet starts.
  noise_of_queue_head :
  assert property (@(posedge clk) disable iff (!armed) noise_pending |-> queue_head_valid &&
                   next_pkt_id == queue_head.pkt_id && next_num_rx == queue_head.num_rx &&
                   next_num_streams == queue_head.num_streams &&
                   next_drsd == (queue_head.mode == MODE_DRSD) && next_num_sc == queue_head.num_sc);

  squashed_rows_within_hold :
  assert property (@(posedge clk) disable iff (!armed)
      row_valid && bank_squash[row_bank] |-> squash_age[row_bank] < 5'(2 * SC_PERIOD));

endmodule

bind gmd_top gmd_top_chk #(.CREDITS(OUT_BEATS)) u_top_chk (
    .*,
    .det_head_take (det_ctrl.head_take),
    .det_head_valid(det_ctrl.head_valid),
    .det_head_desc (det_ctrl.head_desc),
    .mmse_vec_valid(det.valid),
    .mmse_vec_half (det.half),
    .mmse_rec_valid(demap_llr.valid),
    .mmse_rec_half (demap_llr.half),
    .drsd_vec_valid(drsd_det.valid),
    .drsd_vec_half (drsd_det.half),
    .drsd_vec_tag  (drsd_det.tag),
    .drsd_rec_valid(drsd_llr.valid),
    .drsd_rec_half (drsd_llr.half),
    .drsd_rec_tag  (drsd_llr.tag),
    .bank_state     (u_job_ctrl.bank_state),
    .bank_squash    (u_job_ctrl.bank_squash),
    .bank_input_done(u_job_ctrl.u_banks.input_done),
    .squash_age     ({5'(u_job_ctrl.u_banks.squash_age[1]), 5'(u_job_ctrl.u_banks.squash_age[0])}),
    .input_active   (u_job_ctrl.input_active),
    .input_bank     (u_job_ctrl.input_bank),
    .pkt_active     (u_chan_ingest.pkt_active),
    .pkt_bank       (u_chan_ingest.pkt_bank),
    .pkt_discard    (u_chan_ingest.pkt_discard),
    .chan_done      (u_chan_ingest.chan_done),
    .slot_busy      (u_chan_ingest.slot_busy),
    .slot_bank      ({u_chan_ingest.slot_meta[1].bank, u_chan_ingest.slot_meta[0].bank}),
    .row_valid      (u_chan_ingest.row_valid),
    .row_bank       (u_chan_ingest.row_tag.bank),
    .noise_pending  (u_chan_ingest.noise_pending),
    .next_pkt_id    (u_chan_ingest.next_pkt_id),
    .next_num_rx    (u_chan_ingest.next_num_rx),
    .next_num_streams(u_chan_ingest.next_num_streams),
    .next_drsd      (u_chan_ingest.next_drsd),
    .next_num_sc    (u_chan_ingest.next_num_sc),
    .queue_head_valid(pre_ctrl.head_valid),
    .queue_head     (pre_ctrl.head_desc)
);
