// Handshake, ordering, flow-control and prior invariants of gmd_det_seq, bound to every instance.
module gmd_det_seq_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::VEC_PERIOD;
  import gmd_drsd_pkg::PAIR_VEC_PERIOD;
#(
    parameter int unsigned AXIS_W   = 256,
    parameter int unsigned CREDITS  = 128,
    parameter int unsigned CREDIT_W = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  AXIS_W-1:0]               tdata,
    input logic                              tvalid,
    input logic                              tready,
    input logic                              tlast,
    input logic                              take,
    input path_e                             take_path,
    input logic                              take_pair,  // DRSD pair form of the packet
    input logic                              active,
    input logic                              head_take,
    input logic                              abort,
    input logic                              abort_hit,
    input logic                              abort_miss,
    input logic                              abort_release,
    input logic                              last_read_release,
    input logic                              rd_req,
    input logic                              rd_word,
    input logic [    SC_W-1:0]               rd_sc,
    input logic                              rd_bank,
    input logic                              rsp_valid,
    input logic                              det_valid,
    input logic                              det_half,
    input logic                              drsd_valid,
    input logic                              drsd_half,
    input logic                              drsd_tag_pair,
    input logic                              erase_valid,
    input logic                              erase_half,
    input logic                              line_valid,
    input logic                              line_erase,
    input logic                              rec_done,
    input path_e                             rec_path,
    input logic [CREDIT_W-1:0]               credits,
    input logic [         2:0][CREDIT_W-1:0] inflight,

    // PRIORS
    input logic [PRIOR_BEAT_W-1:0]               prior_tdata,
    input logic                                  prior_tvalid,
    input logic                                  prior_tready,
    input logic                                  prior_tlast,
    input logic                                  need_prior,
    input logic                                  rec_ready,
    input logic                                  rec_pop,
    input logic                                  two_beats,
    input logic [MAX_STREAMS-1:0][QAM_W-1:0]     pkt_qam,
    input logic [STREAM_CNT_W-1:0]               pkt_streams,
    input logic                                  pass_open,
    input logic                                  open_pass,
    input logic                                  on_head,
    input logic                                  discard,
    input logic                                  data_take,
    input logic                                  beat,
    input logic                                  early,
    input logic                                  rec_end,
    input logic                                  pass_end,
    input logic [1:0]                            full,
    input logic                                  wr_slot,
    input logic                                  rd_slot,
    input logic [SC_CNT_W-1:0]                   head_num_sc,
    input logic [SYM_W-1:0]                      head_num_sym,
    input logic                                  head_two_beats,
    input prior_rec_t                            det_prior,
    input logic                                  prior_frame_err,
    input logic [PKT_ID_W-1:0]                   prior_frame_err_id,
    input logic [PKT_ID_W-1:0]                   pkt_id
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

  localparam int unsigned TAKE_TO_OUTPUT = 4;

  logic det_first;
  logic drsd_first;
  logic erase_first;
  logic out_first_half;
  logic drsd_take;
  assign det_first = det_valid && !det_half;
  assign drsd_first = drsd_valid && !drsd_half;
  assign erase_first = erase_valid && !erase_half;
  assign out_first_half = det_first || drsd_first || erase_first;
  assign drsd_take = take && take_path == PATH_DRSD;

  // VECTOR HANDSHAKE
  tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready);

  tvalid_held :
  assert property (@(posedge clk) disable iff (!armed) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  no_take_between_halves :
  assert property (@(posedge clk) disable iff (!armed) take |=> !take);

  // PACKETS
  head_take_when_idle :
  assert property (@(posedge clk) disable iff (!armed) head_take |-> !active);

  // ONE OUTPUT PER TAKEN VECTOR
  take_yields_output :
  assert property (@(posedge clk) disable iff (!armed) take |-> ##TAKE_TO_OUTPUT out_first_half);

  output_has_take :
  assert property (@(posedge clk) disable iff (!armed) out_first_half |-> $past(
      take, TAKE_TO_OUTPUT
  ));

  one_path_per_cycle :
  assert property (@(posedge clk) disable iff (!armed) $onehot0({det_valid, drsd_valid, erase_valid}));

  output_on_take_path :
  assert property (@(posedge clk) disable iff (!armed)
      out_first_half |-> $past(take_path, TAKE_TO_OUTPUT) ==
      (drsd_first ? PATH_DRSD : erase_first ? PATH_ERASE : PATH_MMSE));

  det_halves_in_order :
  assert property (@(posedge clk) disable iff (!armed) det_first |=> det_valid && det_half);

  drsd_halves_in_order :
  assert property (@(posedge clk) disable iff (!armed) drsd_first |=> drsd_valid && drsd_half);

  erase_halves_in_order :
  assert property (@(posedge clk) disable iff (!armed) erase_first |=> erase_valid && erase_half);

  // DRSD RATE
  drsd_take_spacing :
  assert property (@(posedge clk) disable iff (!armed) drsd_take |=> !take [* VEC_PERIOD - 1]);

  drsd_output_spacing :
  assert property (@(posedge clk) disable iff (!armed)
      drsd_first |=> !drsd_first [* VEC_PERIOD - 1]);

  // PAIR FORM
  // The form of the DRSD records in flight is tracked here from the takes and the assembler's
  // reports, apart from the sequencer's own register.
  logic                drsd_owed_pair;
  logic [CREDIT_W-1:0] drsd_owed;
  logic                pair_take;

  assign pair_take = drsd_take && take_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drsd_owed      <= '0;
      drsd_owed_pair <= 1'b0;
    end else begin
      drsd_owed <= drsd_owed + CREDIT_W'(drsd_take) - CREDIT_W'(rec_done && rec_path == PATH_DRSD);
      if (drsd_take) drsd_owed_pair <= take_pair;
    end
  end

  pair_take_spacing :
  assert property (@(posedge clk) disable iff (!armed) pair_take |=> !take [* PAIR_VEC_PERIOD - 1]);

  pair_output_spacing :
  assert property (@(posedge clk) disable iff (!armed)
      drsd_first && drsd_tag_pair |=> !drsd_first [* PAIR_VEC_PERIOD - 1]);

  drsd_form_on_tag :
  assert property (@(posedge clk) disable iff (!armed)
      drsd_first |-> drsd_tag_pair == $past(take_pair, TAKE_TO_OUTPUT));

  // Records of the two DRSD forms have different latencies, so a change of form must find the DRSD
  // path empty.
  form_change_on_idle_path :
  assert property (@(posedge clk) disable iff (!armed)
      drsd_take && drsd_owed != '0 |-> take_pair == drsd_owed_pair);

  drsd_owed_matches :
  assert property (@(posedge clk) disable iff (!armed) drsd_owed == inflight[PATH_DRSD]);

  // STATE READS
  word1_follows_word0 :
  assert property (@(posedge clk) disable iff (!armed)
      rd_req && !rd_word |=> rd_req && rd_word && $stable(
      rd_sc
  ) && $stable(
      rd_bank
  ));

  response_matches_line :
  assert property (@(posedge clk) disable iff (!armed) rsp_valid == (line_valid && !line_erase));

  one_release_source :
  assert property (@(posedge clk) disable iff (!armed) !(abort_release && last_read_release));

  // ABORT ANSWER
  abort_answered :
  assert property (@(posedge clk) disable iff (!armed) abort |=> abort_hit != abort_miss);

  answer_needs_abort :
  assert property (@(posedge clk) disable iff (!armed) abort_hit || abort_miss |-> $past(abort));

  // CREDITS AND PATHS
  credits_in_range :
  assert property (@(posedge clk) disable iff (!armed) credits <= CREDIT_W'(CREDITS));

  one_path_in_flight :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {inflight[2] != '0, inflight[1] != '0, inflight[0] != '0}
  ));

  // Records of different paths can never pass each other when every take finds the other
  // paths empty.
  take_on_idle_paths :
  assert property (@(posedge clk) disable iff (!armed)
      take |-> (take_path == PATH_MMSE || inflight[PATH_MMSE] == '0) &&
      (take_path == PATH_DRSD || inflight[PATH_DRSD] == '0) &&
      (take_path == PATH_ERASE || inflight[PATH_ERASE] == '0));

  record_has_vector :
  assert property (@(posedge clk) disable iff (!armed) rec_done |-> inflight[rec_path] != '0);

  // PRIOR HANDSHAKE
  prior_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !prior_tready);

  prior_tvalid_held :
  assert property (@(posedge clk) disable iff (!armed) prior_tvalid && !prior_tready |=> prior_tvalid
      && $stable(prior_tdata) && $stable(prior_tlast));

  // PAIRING
  take_with_record :
  assert property (@(posedge clk) disable iff (!armed) take && need_prior |-> rec_ready);

  pop_only_with_take :
  assert property (@(posedge clk) disable iff (!armed) rec_pop |-> take && need_prior);

  // A record is written only into a slot that holds nothing still to be delivered, and the prior
  // side never waits while it has room, so a slow prior stream can only hold back tready.
  write_into_free_slot :
  assert property (@(posedge clk) disable iff (!armed) data_take && !beat |-> full != 2'd2);

  popped_slot_not_written :
  assert property (@(posedge clk) disable iff (!armed) rec_pop && data_take |-> wr_slot != rd_slot);

  ready_with_room :
  assert property (@(posedge clk) disable iff (!armed)
      pass_open && !discard && (beat || full != 2'd2) |-> prior_tready);

  full_in_range :
  assert property (@(posedge clk) disable iff (!armed) full <= 2'd2);

  // Beats taken into records are kept here in order, and every vector of a pass with priors takes
  // one record's worth, stopping after a tlast. Its expected priors are unpacked by walking the
  // record's LLRs stream by stream and compared with both halves at the output.
  localparam int unsigned BEAT_QUEUE = 8;
  localparam int unsigned BEAT_QUEUE_W = $clog2(BEAT_QUEUE);
  localparam int unsigned DELAY = TAKE_TO_OUTPUT;

  logic [PRIOR_BEAT_W-1:0] beat_data [BEAT_QUEUE];
  logic [BEAT_QUEUE-1:0] beat_last;
  logic [BEAT_QUEUE_W-1:0] beat_head;
  logic [BEAT_QUEUE_W:0] beat_count;
  logic [1:0] pop_beats;
  logic cut_short;
  prior_rec_t take_expect;
  prior_rec_t expect_line [DELAY];
  prior_rec_t expect_out;
  prior_rec_t expect_half1;

  always_comb begin
    logic [1:0][PRIOR_BEAT_W-1:0] beats;
    int n;
    beats = '0;
    pop_beats = 2'd1;
    beats[0] = beat_data[beat_head];
    cut_short = 1'b0;
    if (two_beats) begin
      if (beat_last[beat_head]) begin
        cut_short = 1'b1;
      end else begin
        pop_beats = 2'd2;
        beats[1] = beat_data[BEAT_QUEUE_W'(beat_head + 1'b1)];
      end
    end
    take_expect = '0;
    n = 0;
    if (need_prior && !cut_short) begin
      for (int s = 0; s < MAX_STREAMS; s++) begin
        for (int j = 0; j < MAX_SYM_BITS; j++) begin
          if (s < int'(pkt_streams) && j < 2 * int'(qam_axis_bits(pkt_qam[s]))) begin
            take_expect[s][j] = beats[n/LLR_LANES][(n%LLR_LANES)*LLR_W+:LLR_W];
            if (take_expect[s][j] == 8'h80) take_expect[s][j] = 8'h81;
            n++;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_head  <= '0;
      beat_count <= '0;
    end else begin
      beat_head  <= beat_head + ((take && need_prior) ? BEAT_QUEUE_W'(pop_beats) : '0);
      beat_count <= beat_count + (BEAT_QUEUE_W + 1)'(data_take) -
          ((take && need_prior) ? (BEAT_QUEUE_W + 1)'(pop_beats) : '0);
    end
    if (data_take) begin
      beat_data[BEAT_QUEUE_W'(beat_head + beat_count)] <= prior_tdata;
      beat_last[BEAT_QUEUE_W'(beat_head + beat_count)] <= prior_tlast;
    end
  end

  always_ff @(posedge clk) begin
    expect_line[0] <= take_expect;
    for (int i = 1; i < DELAY; i++) expect_line[i] <= expect_line[i-1];
    expect_half1 <= expect_out;
  end
  assign expect_out = expect_line[DELAY-1];

  beats_before_pop :
  assert property (@(posedge clk) disable iff (!armed)
      take && need_prior |-> beat_count >= (BEAT_QUEUE_W + 1)'(pop_beats));

  beat_queue_bound :
  assert property (@(posedge clk) disable iff (!armed) beat_count <= (BEAT_QUEUE_W + 1)'(5));

  half0_priors :
  assert property (@(posedge clk) disable iff (!armed)
      (det_valid || drsd_valid) && !det_half |-> det_prior == expect_out);

  half1_priors :
  assert property (@(posedge clk) disable iff (!armed)
      (det_valid || drsd_valid) && det_half |-> det_prior == expect_half1);

  // PRIOR COUNT PER PASS
  // The beats of a pass, counted from its opening, end exactly at its count unless a tlast came
  // first.
  localparam int unsigned BEAT_COUNT_W = SYM_W + SC_CNT_W + 1;
  logic [BEAT_COUNT_W-1:0] pass_beats;
  logic [BEAT_COUNT_W-1:0] pass_expected;

  always_ff @(posedge clk) begin
    if (open_pass) begin
      pass_beats <= '0;
      pass_expected <= BEAT_COUNT_W'(head_num_sc) * BEAT_COUNT_W'(head_num_sym) *
          (head_two_beats ? BEAT_COUNT_W'(2) : BEAT_COUNT_W'(1));
    end else if (data_take) begin
      pass_beats <= pass_beats + 1'b1;
    end
  end

  pass_ends_at_count :
  assert property (@(posedge clk) disable iff (!armed)
      pass_end |-> pass_beats + 1'b1 == pass_expected);

  early_before_count :
  assert property (@(posedge clk) disable iff (!armed)
      early |-> prior_tlast && pass_beats + 1'b1 < pass_expected);

  beats_only_while_open :
  assert property (@(posedge clk) disable iff (!armed) data_take |-> pass_open);

  // Job control marks the started packet, so the fault names it.
  prior_err_of_started_pass :
  assert property (@(posedge clk) disable iff (!armed)
      prior_frame_err |-> prior_frame_err_id == pkt_id);

  // COVER POINTS
  prior_fault_held :
  cover property (@(posedge clk) disable iff (!armed) prior_frame_err && $past(head_take));

  prior_cut_early :
  cover property (@(posedge clk) disable iff (!armed) early);

  prior_cut_in_record :
  cover property (@(posedge clk) disable iff (!armed) early && !rec_end);

  prior_discard_ends :
  cover property (@(posedge clk) disable iff (!armed) discard && prior_tvalid && prior_tready && prior_tlast);

  prior_opened_ahead :
  cover property (@(posedge clk) disable iff (!armed) pass_open && on_head && data_take);

  prior_waits_for_stream :
  cover property (@(posedge clk) disable iff (!armed) tvalid && active && need_prior && !rec_ready);

  abort_hit_seen :
  cover property (@(posedge clk) disable iff (!armed) abort_hit);

  abort_with_take :
  cover property (@(posedge clk) disable iff (!armed) abort && take);

  waiting_for_credits :
  cover property (@(posedge clk) disable iff (!armed) tvalid && active && credits < CREDIT_W'(2));

  erasure_soon_after_mmse :
  cover property (@(posedge clk) disable iff (!armed) erase_valid && $past(det_valid, 8));

  drsd_after_mmse :
  cover property (@(posedge clk) disable iff (!armed) drsd_take && $past(rec_done && rec_path == PATH_MMSE));

  mmse_after_drsd :
  cover property (@(posedge clk) disable iff (!armed)
      take && take_path == PATH_MMSE && $past(rec_done && rec_path == PATH_DRSD));

  pair_at_rate :
  cover property (@(posedge clk) disable iff (!armed) pair_take && $past(pair_take, PAIR_VEC_PERIOD));

  pair_waits_for_form :
  cover property (@(posedge clk) disable iff (!armed)
      tvalid && active && !tready && drsd_owed != '0 && drsd_owed_pair != take_pair &&
      take_path == PATH_DRSD);

  pair_after_one_stream :
  cover property (@(posedge clk) disable iff (!armed)
      pair_take && $past(rec_done && rec_path == PATH_DRSD && !drsd_owed_pair));

  one_stream_after_pair :
  cover property (@(posedge clk) disable iff (!armed)
      drsd_take && !take_pair && $past(rec_done && rec_path == PATH_DRSD && drsd_owed_pair));

  pair_erasure :
  cover property (@(posedge clk) disable iff (!armed) take && take_path == PATH_ERASE && take_pair);

endmodule

bind gmd_det_seq gmd_det_seq_chk #(
    .AXIS_W  (AXIS_W),
    .CREDITS (CREDITS),
    .CREDIT_W(CREDIT_W)
) u_det_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tdata            (s_axis_vec_tdata),
    .tvalid           (s_axis_vec_tvalid),
    .tready           (s_axis_vec_tready),
    .tlast            (s_axis_vec_tlast),
    .take             (take),
    .take_path        (take_path),
    .take_pair        (pkt_pair),
    .active           (active),
    .head_take        (ctrl.head_take),
    .abort            (ctrl.abort),
    .abort_hit        (ctrl.abort_hit),
    .abort_miss       (ctrl.abort_miss),
    .abort_release    (abort_release),
    .last_read_release(s1_valid && s1_half && !s1_erase && s1_tag.last),
    .rd_req           (rd.req),
    .rd_word          (rd.word),
    .rd_sc            (rd.sc),
    .rd_bank          (rd.bank),
    .rsp_valid        (rd.rsp_valid),
    .det_valid        (det.valid),
    .det_half         (det.half),
    .drsd_valid       (drsd_det.valid),
    .drsd_half        (drsd_det.half),
    .drsd_tag_pair    (drsd_det.tag.pair),
    .erase_valid      (erase.valid),
    .erase_half       (erase.half),
    .line_valid       (dl_valid[STATE_RD_LAT-1]),
    .line_erase       (dl_erase[STATE_RD_LAT-1]),
    .rec_done         (credit.rec_done),
    .rec_path         (credit.rec_path),
    .credits          (credits),
    .inflight         (inflight),
    .prior_tdata      (s_axis_prior_tdata),
    .prior_tvalid     (s_axis_prior_tvalid),
    .prior_tready     (s_axis_prior_tready),
    .prior_tlast      (s_axis_prior_tlast),
    .need_prior       (need_prior),
    .rec_ready        (rec_ready),
    .rec_pop          (rec_pop),
    .two_beats        (pkt_two_beats),
    .pkt_qam          (pkt_qam),
    .pkt_streams      (pkt_streams),
    .pass_open        (u_prior.open),
    .open_pass        (u_prior.open_pass),
    .on_head          (u_prior.on_head),
    .discard          (u_prior.discard),
    .data_take        (u_prior.data_take),
    .beat             (u_prior.beat),
    .early            (u_prior.early),
    .rec_end          (u_prior.rec_end),
    .pass_end         (u_prior.pass_end),
    .full             (u_prior.full),
    .wr_slot          (u_prior.wr_slot),
    .rd_slot          (u_prior.rd_slot),
    .head_num_sc      (ctrl.head_desc.num_sc),
    .head_num_sym     (ctrl.head_desc.num_sym),
    .head_two_beats   (u_prior.head_two_beats),
    .det_prior        (det.prior),
    .prior_frame_err   (ctrl.prior_frame_err),
    .prior_frame_err_id(ctrl.prior_frame_err_id),
    .pkt_id            (pkt_id)
);
