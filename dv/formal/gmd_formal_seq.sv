// Sequencer proof harness: counting, paths, aborts, credits and bank reads at 2 RX and 2 streams.
module gmd_formal_seq
  import gmd_pkg::*;
  import gmd_formal_pkg::*;
  import gmd_drsd_pkg::VEC_PERIOD;
  import gmd_drsd_pkg::PAIR_VEC_PERIOD;
#(
    parameter int unsigned NUM_RX = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_SUBCARRIERS = 2,
    parameter int unsigned CREDITS = 4,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // JOB CONTROL STAND-IN
    input logic                head_valid,
    input desc_t               head_desc,
    input logic                head_bank,
    input logic                head_drain,
    input logic                head_ready,
    input logic                abort_det,
    input logic [PKT_ID_W-1:0] abort_id,

    // OUTPUT BUFFER STAND-IN
    input logic  beat_return,
    input logic  rec_done,
    input path_e rec_path,

    // VECTOR STREAM
    input logic [AXIS_W-1:0] s_axis_vec_tdata,
    input logic              s_axis_vec_tvalid,
    input logic              s_axis_vec_tlast,

    // PRIOR STREAM
    input logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input logic                    s_axis_prior_tvalid,
    input logic                    s_axis_prior_tlast
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned TAKE_TO_OUTPUT = 4;
  localparam int unsigned PATHS = 3;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned HOLD_REF_W = $clog2(PAIR_VEC_PERIOD);

  // UNIT INTERFACES
  gmd_bank_if bank ();
  gmd_det_ctrl_if det_ctrl ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) state_rd ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) drsd_det ();
  gmd_llr_if #(.LANES(LANES)) erase_llr ();
  gmd_credit_if credit ();

  logic vec_tready;
  logic prior_tready;

  assign det_ctrl.head_valid = head_valid;
  assign det_ctrl.head_desc  = head_desc;
  assign det_ctrl.head_bank  = head_bank;
  assign det_ctrl.head_drain = head_drain;
  assign det_ctrl.head_ready = head_ready;
  assign det_ctrl.abort      = abort_det;
  assign det_ctrl.abort_id   = abort_id;

  assign credit.beat_return  = beat_return;
  assign credit.rec_done     = rec_done;
  assign credit.rec_path     = rec_path;

  assign bank.state          = '{default: BANK_DRAINING};
  assign bank.squash         = '0;
  assign state_wr.valid      = 1'b0;
  assign state_wr.bank       = 1'b0;
  assign state_wr.sc         = '0;
  assign state_wr.word       = 1'b0;
  assign state_wr.data       = '0;
  assign state_wr.last_sc    = 1'b0;
  assign state_wr.ill        = 1'b0;

  // DESIGN UNDER PROOF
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

  gmd_det_seq #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS),
      .CREDITS(CREDITS)
  ) u_det_seq (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_vec_tdata(s_axis_vec_tdata),
      .s_axis_vec_tvalid(s_axis_vec_tvalid),
      .s_axis_vec_tready(vec_tready),
      .s_axis_vec_tlast(s_axis_vec_tlast),
      .s_axis_prior_tdata(s_axis_prior_tdata),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(prior_tready),
      .s_axis_prior_tlast(s_axis_prior_tlast),
      .ctrl(det_ctrl),
      .rd(state_rd),
      .det(det),
      .drsd_det(drsd_det),
      .erase(erase_llr),
      .credit(credit)
  );

  // REFERENCE SEQUENCER
  // Counts, paths and the ABORT.DET rule follow the descriptor and the abort requests,
  // computed here apart from the sequencer.
  logic                vec_take;
  logic                ref_active;
  logic [PKT_ID_W-1:0] ref_pkt_id;
  logic [SC_CNT_W-1:0] ref_num_sc;
  logic [   SYM_W-1:0] ref_num_sym;
  logic [    SC_W-1:0] ref_sc;
  logic [   SYM_W-1:0] ref_sym;
  logic                ref_erase;
  logic                ref_drsd;
  logic                ref_pair;
  logic                ref_bank;
  logic                ref_two;
  logic                ref_sc_end;
  logic                ref_sym_end;
  logic                ref_last;
  logic                ref_hit;
  logic                ref_hit_q;
  logic                ref_prior;
  path_e               ref_path;

  assign vec_take    = s_axis_vec_tvalid && vec_tready && rst_n;
  assign ref_sc_end  = SC_CNT_W'(ref_sc) + 1'b1 == ref_num_sc;
  assign ref_sym_end = ref_sym + 1'b1 == ref_num_sym;
  assign ref_last    = ref_sc_end && ref_sym_end;
  assign ref_hit     = abort_det && ref_active && !ref_erase && abort_id == ref_pkt_id &&
      !(vec_take && ref_last);
  assign ref_path    = ref_erase ? PATH_ERASE : ref_drsd ? PATH_DRSD : PATH_MMSE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_active <= 1'b0;
      ref_erase  <= 1'b0;
      ref_prior  <= 1'b0;
      ref_drsd   <= 1'b0;
      ref_pair   <= 1'b0;
      ref_hit_q  <= 1'b0;
    end else begin
      ref_hit_q <= ref_hit;
      if (det_ctrl.head_take) begin
        ref_active <= 1'b1;
        ref_pkt_id <= head_desc.pkt_id;
        ref_num_sc <= head_desc.num_sc;
        ref_num_sym <= head_desc.num_sym;
        ref_erase <= head_drain;
        ref_drsd <= head_desc.mode == MODE_DRSD;
        ref_pair <= head_desc.mode == MODE_DRSD && head_desc.pair;
        ref_prior <= head_desc.prior;
        ref_bank <= head_bank;
        ref_two <= rec_llr_count(head_desc.qam, head_desc.num_streams) > REC_LLR_W'(LLR_LANES);
        ref_sc <= '0;
        ref_sym <= '0;
      end else begin
        if (ref_hit) ref_erase <= 1'b1;
        if (vec_take) begin
          if (ref_sc_end) begin
            ref_sc <= '0;
            ref_sym <= ref_sym + 1'b1;
            if (ref_sym_end) ref_active <= 1'b0;
          end else begin
            ref_sc <= ref_sc + 1'b1;
          end
        end
      end
    end
  end

  // EXPECTED OUTPUTS
  typedef struct packed {
    logic                valid;
    path_e               path;
    logic [PKT_ID_W-1:0] pkt_id;
    logic [SYM_W-1:0]    sym;
    logic [SC_W-1:0]     sc;
    logic                first;
    logic                last;
    logic                pair;
  } expect_t;

  expect_t [TAKE_TO_OUTPUT-1:0] expected;
  expect_t now_expected;
  logic    out_first;
  logic    out_second;
  path_e   out_path;
  vec_tag_t out_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TAKE_TO_OUTPUT; i++) expected[i].valid <= 1'b0;
    end else begin
      expected[0] <= '{
          valid: vec_take,
          path: ref_path,
          pkt_id: ref_pkt_id,
          sym: ref_sym,
          sc: ref_sc,
          first: ref_sym == '0 && ref_sc == '0,
          last: ref_last,
          pair: ref_pair
      };
      for (int i = 1; i < TAKE_TO_OUTPUT; i++) expected[i] <= expected[i-1];
    end
  end

  assign now_expected = expected[TAKE_TO_OUTPUT-1];
  assign out_first = (det.valid && !det.half) || (drsd_det.valid && !drsd_det.half) ||
      (erase_llr.valid && !erase_llr.half);
  assign out_second = (det.valid && det.half) || (drsd_det.valid && drsd_det.half) ||
      (erase_llr.valid && erase_llr.half);
  assign out_path = det.valid ? PATH_MMSE : drsd_det.valid ? PATH_DRSD : PATH_ERASE;
  assign out_tag = det.valid ? det.tag : drsd_det.valid ? drsd_det.tag : erase_llr.tag;

  // RECORDS OWED PER PATH AND BEATS OWED
  logic [PATHS-1:0][COUNT_W-1:0] owed;
  logic owed_pair;  // form of the DRSD records owed
  logic [COUNT_W-1:0] beats;
  logic [COUNT_W-1:0] beats_next;
  logic [COUNT_W-1:0] buffered;  // beats of records that reached the buffer, not yet sent

  assign beats_next = beats + (vec_take ? (ref_two ? COUNT_W'(2) : COUNT_W'(1)) : '0) -
      COUNT_W'(beat_return);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed      <= '0;
      owed_pair <= 1'b0;
      beats     <= '0;
      buffered  <= '0;
    end else begin
      if (vec_take && ref_path == PATH_DRSD) owed_pair <= ref_pair;
      buffered <= buffered + COUNT_W'(rec_done) - COUNT_W'(beat_return);
      for (int p = 0; p < PATHS; p++) begin
        owed[p] <= owed[p] + COUNT_W'(vec_take && ref_path == path_e'(p)) -
            COUNT_W'(rec_done && rec_path == path_e'(p));
      end
      beats <= beats_next;
    end
  end

  // DRAINING WINDOW
  logic [BANKS-1:0] drain_open;  // packet taken from the bank, bank not yet released

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (det_ctrl.bank_release && det_ctrl.release_bank == 1'(b)) drain_open[b] <= 1'b0;
        if (det_ctrl.head_take && !head_drain && head_bank == 1'(b)) drain_open[b] <= 1'b1;
      end
    end
  end

  // ASSUMPTIONS
  // Job control offers only legal descriptors, keeps its head until the take and never offers
  // a ready head whose bank is still draining. The buffer reports only records that it was sent, each of one beat at 2
  // streams, and returns a beat only after its record.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  // The head stays until it is taken, as the bank proof shows of job control.
  logic  head_held;
  desc_t head_desc_q;
  logic  head_bank_q;

  always_ff @(posedge clk) begin
    head_held <= rst_n && head_valid && !det_ctrl.head_take;
    head_desc_q <= head_desc;
    head_bank_q <= head_bank;
  end

  always_comb begin
    if (init) assume (!rst_n);
    assume (!(rst_n && head_held) || (head_valid && head_desc == head_desc_q &&
            head_bank == head_bank_q));
    assume (desc_legal(head_desc, NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));
    assume (!(head_valid && head_ready && !head_drain && drain_open[head_bank]));
    assume (!rec_done || (rec_path == PATH_MMSE && owed[PATH_MMSE] != '0) ||
            (rec_path == PATH_DRSD && owed[PATH_DRSD] != '0) ||
            (rec_path == PATH_ERASE && owed[PATH_ERASE] != '0));
    assume (!beat_return || buffered != '0);
  end

  // COUNTING AND PATHS
  vector_in_packet :
  assert property (@(posedge clk) !vec_take || ref_active);

  packet_after_last_vector :
  assert property (@(posedge clk) !rst_n || !det_ctrl.head_take || !ref_active);

  one_output_per_take :
  assert property (@(posedge clk) !rst_n || out_first == now_expected.valid);

  output_on_take_path :
  assert property (@(posedge clk) !rst_n || !out_first || out_path == now_expected.path);

  output_tag :
  assert property (@(posedge clk) !rst_n || !out_first || (out_tag.pkt_id == now_expected.pkt_id
                   && out_tag.sym == now_expected.sym && out_tag.sc == now_expected.sc
                   && out_tag.first == now_expected.first && out_tag.last == now_expected.last
                   && out_tag.erasure == (now_expected.path == PATH_ERASE)
                   && out_tag.pair == now_expected.pair));

  one_port_at_a_time :
  assert property (@(posedge clk) !rst_n ||
                   2'(det.valid) + 2'(drsd_det.valid) + 2'(erase_llr.valid) <= 2'd1);

  abort_rule :
  assert property (@(posedge clk) !rst_n || det_ctrl.abort_hit == ref_hit_q);

  // Records of different paths cannot pass each other, because a vector is taken only while
  // every other path owes nothing. The two DRSD forms count as two paths here.
  take_on_idle_paths :
  assert property (@(posedge clk) !vec_take || (
      (ref_path == PATH_MMSE || owed[PATH_MMSE] == '0) &&
      (ref_path == PATH_DRSD || owed[PATH_DRSD] == '0) &&
      (ref_path == PATH_ERASE || owed[PATH_ERASE] == '0) &&
      (ref_path != PATH_DRSD || owed[PATH_DRSD] == '0 || owed_pair == ref_pair)));

  beats_within_credits :
  assert property (@(posedge clk) !rst_n || beats <= COUNT_W'(CREDITS));

  logic  first_q;
  path_e path_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else begin
      first_q <= out_first;
      path_q <= out_path;
    end
  end

  second_half_follows :
  assert property (@(posedge clk) !rst_n || out_second == first_q);

  second_half_same_path :
  assert property (@(posedge clk) !rst_n || !out_second || out_path == path_q);

  // BANK READS
  read_in_drain_window :
  assert property (@(posedge clk) !rst_n || !state_rd.req || drain_open[state_rd.bank]);

  release_in_drain_window :
  assert property (@(posedge clk) !rst_n || !det_ctrl.bank_release ||
                   drain_open[det_ctrl.release_bank]);


  // PRIOR STREAM
  // The prior stream may only hold back a vector that the reference would take without
  // priors. A stream that was valid in the cycle before, with no fault since its last tlast,
  // holds back no vector after the first of a pass.
  logic [HOLD_REF_W-1:0] ref_hold;
  logic                  ref_ready_base;
  logic                  prior_valid_q;
  logic                  prior_clean;  // no prior fault since the last tlast taken
  logic                  prior_clean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_hold <= '0;
    end else if (vec_take) begin
      ref_hold <= (ref_path != PATH_DRSD) ? HOLD_REF_W'(1) :
          ref_pair ? HOLD_REF_W'(PAIR_VEC_PERIOD - 1) : HOLD_REF_W'(VEC_PERIOD - 1);
    end else if (ref_hold != '0) begin
      ref_hold <= ref_hold - 1'b1;
    end
  end

  assign ref_ready_base = rst_n && ref_active && ref_hold == '0 && beats < COUNT_W'(CREDITS) &&
      (ref_path == PATH_MMSE || owed[PATH_MMSE] == '0) &&
      (ref_path == PATH_DRSD || owed[PATH_DRSD] == '0) &&
      (ref_path == PATH_ERASE || owed[PATH_ERASE] == '0) &&
      (ref_path != PATH_DRSD || owed[PATH_DRSD] == '0 || owed_pair == ref_pair);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_valid_q <= 1'b0;
      prior_clean <= 1'b1;
      prior_clean_q <= 1'b1;
    end else begin
      prior_valid_q <= s_axis_prior_tvalid;
      prior_clean_q <= prior_clean;
      if (det_ctrl.prior_frame_err) prior_clean <= 1'b0;
      else if (s_axis_prior_tvalid && prior_tready && s_axis_prior_tlast) prior_clean <= 1'b1;
    end
  end

  prior_stalls_only_vectors :
  assert property (@(posedge clk) !vec_tready || ref_ready_base);

  rate_without_prior :
  assert property (@(posedge clk) !rst_n || ref_prior || vec_tready == ref_ready_base);

  rate_with_prior :
  assert property (@(posedge clk) !(ref_ready_base && ref_prior && prior_valid_q && prior_clean_q &&
                   !det_ctrl.prior_frame_err && !(ref_sc == '0 && ref_sym == '0)) || vec_tready);

  prior_fault_names_pass :
  assert property (@(posedge clk) !rst_n || !det_ctrl.prior_frame_err ||
                   (ref_active && det_ctrl.prior_frame_err_id == ref_pkt_id));

  no_prior_beat_in_reset :
  assert property (@(posedge clk) rst_n || !prior_tready);

  // REACHED EVENTS
  logic [BANKS-1:0] released;
  logic             hit_seen;  // the started packet was hit by ABORT.DET
  logic             past_pair_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= '0;
      hit_seen <= 1'b0;
      past_pair_take <= 1'b0;
    end else begin
      if (det_ctrl.bank_release) released[det_ctrl.release_bank] <= 1'b1;
      if (vec_take && ref_path == PATH_DRSD && ref_pair) past_pair_take <= 1'b1;
      if (det_ctrl.head_take) hit_seen <= 1'b0;
      else if (det_ctrl.abort_hit) hit_seen <= 1'b1;
    end
  end

  take_mmse :
  cover property (@(posedge clk) vec_take && ref_path == PATH_MMSE && owed[PATH_DRSD] == '0 &&
                  ref_last);

  take_drsd_second_symbol :
  cover property (@(posedge clk) vec_take && ref_path == PATH_DRSD && ref_sym != '0);

  take_pair_at_rate :
  cover property (@(posedge clk) vec_take && ref_path == PATH_DRSD && ref_pair && ref_sc != '0);

  pair_waits_for_one_stream :
  cover property (@(posedge clk) rst_n && ref_active && s_axis_vec_tvalid && ref_path == PATH_DRSD &&
                  ref_pair && owed[PATH_DRSD] != '0 && !owed_pair);

  one_stream_after_pair :
  cover property (@(posedge clk) vec_take && ref_path == PATH_DRSD && !ref_pair && past_pair_take);

  pair_erasure_after_abort :
  cover property (@(posedge clk) vec_take && hit_seen && ref_path == PATH_ERASE && ref_pair);

  erasure_after_abort :
  cover property (@(posedge clk) vec_take && hit_seen && ref_path == PATH_ERASE);

  both_banks_released :
  cover property (@(posedge clk) rst_n && &released);

  credits_used_up :
  cover property (@(posedge clk) rst_n && beats == COUNT_W'(CREDITS));

  prior_drsd_at_rate :
  cover property (@(posedge clk) vec_take && ref_prior && ref_path == PATH_DRSD && ref_sc != '0 &&
                  prior_valid_q);

  prior_fault_reported :
  cover property (@(posedge clk) rst_n && det_ctrl.prior_frame_err);

  // INDUCTION HELPERS
  // These tie the sequencer's registers to the reference, so that k-induction closes. Each is
  // proved like the properties above.
  expect_t [TAKE_TO_OUTPUT-1:0] seq_stage;

  always_comb begin
    seq_stage[0] = '{
        valid: u_det_seq.s1_valid && !u_det_seq.s1_half,
        path: u_det_seq.s1_erase ? PATH_ERASE : u_det_seq.s1_drsd ? PATH_DRSD : PATH_MMSE,
        pkt_id: u_det_seq.s1_tag.pkt_id,
        sym: u_det_seq.s1_tag.sym,
        sc: u_det_seq.s1_tag.sc,
        first: u_det_seq.s1_tag.first,
        last: u_det_seq.s1_tag.last,
        pair: u_det_seq.s1_tag.pair
    };
    for (int i = 1; i < TAKE_TO_OUTPUT; i++) begin
      seq_stage[i] = '{
          valid: u_det_seq.dl_valid[i-1] && !u_det_seq.dl_half[i-1],
          path: u_det_seq.dl_erase[i-1] ? PATH_ERASE :
                u_det_seq.dl_drsd[i-1] ? PATH_DRSD : PATH_MMSE,
          pkt_id: u_det_seq.dl_tag[i-1].pkt_id,
          sym: u_det_seq.dl_tag[i-1].sym,
          sc: u_det_seq.dl_tag[i-1].sc,
          first: u_det_seq.dl_tag[i-1].first,
          last: u_det_seq.dl_tag[i-1].last,
          pair: u_det_seq.dl_tag[i-1].pair
      };
    end
  end

  helper_active :
  assert property (@(posedge clk) !rst_n || u_det_seq.active == ref_active);

  helper_packet :
  assert property (@(posedge clk) !rst_n || !ref_active || (u_det_seq.pkt_id == ref_pkt_id &&
                   u_det_seq.pkt_num_sc == ref_num_sc && u_det_seq.pkt_num_sym == ref_num_sym &&
                   u_det_seq.sc == ref_sc && u_det_seq.sym == ref_sym &&
                   u_det_seq.sc_end == ref_sc_end && u_det_seq.sym_end == ref_sym_end &&
                   u_det_seq.first == (ref_sc == '0 && ref_sym == '0) &&
                   u_det_seq.pkt_bank == ref_bank && u_det_seq.pkt_two_beats == ref_two &&
                   u_det_seq.pkt_drsd == ref_drsd && u_det_seq.pkt_pair == ref_pair));

  helper_form :
  assert property (@(posedge clk) !rst_n || (u_det_seq.inflight_pair == owed_pair &&
                   u_det_seq.hold == ref_hold));

  helper_erase :
  assert property (@(posedge clk) !rst_n || u_det_seq.pkt_erase == ref_erase);

  helper_counts_in_range :
  assert property (@(posedge clk) !rst_n || !ref_active || (ref_num_sc != '0 &&
                   ref_num_sc <= SC_CNT_W'(MAX_SUBCARRIERS) && SC_CNT_W'(ref_sc) < ref_num_sc &&
                   ref_sym < ref_num_sym && !ref_two));

  helper_credits :
  assert property (@(posedge clk) !rst_n || u_det_seq.credits == 3'(CREDITS - beats));

  helper_inflight :
  assert property (@(posedge clk) !rst_n || (u_det_seq.inflight[PATH_MMSE] == 3'(owed[PATH_MMSE]) &&
                   u_det_seq.inflight[PATH_DRSD] == 3'(owed[PATH_DRSD]) &&
                   u_det_seq.inflight[PATH_ERASE] == 3'(owed[PATH_ERASE]) &&
                   owed[PATH_MMSE] <= COUNT_W'(CREDITS) && owed[PATH_DRSD] <= COUNT_W'(CREDITS) &&
                   owed[PATH_ERASE] <= COUNT_W'(CREDITS) && buffered <= COUNT_W'(CREDITS) &&
                   owed[PATH_MMSE] + owed[PATH_DRSD] + owed[PATH_ERASE] + buffered == beats));

  for (genvar i = 0; i < TAKE_TO_OUTPUT; i++) begin : g_stage
    helper_stage :
    assert property (@(posedge clk) !rst_n || (seq_stage[i].valid == expected[i].valid &&
                     (!expected[i].valid || seq_stage[i] == expected[i])));
  end

  helper_halves :
  assert property (@(posedge clk) !rst_n || ((u_det_seq.s1_valid && u_det_seq.s1_half) ==
                   (expected[1].valid) && (!u_det_seq.dl_valid[0] || u_det_seq.dl_half[0] ||
                   expected[1].valid)));

  helper_reads_open :
  assert property (@(posedge clk) !rst_n || ((!ref_active || ref_erase ||
                   drain_open[ref_bank]) && (!u_det_seq.s1_valid || u_det_seq.s1_erase ||
                   drain_open[u_det_seq.s1_bank])));

  // Prior side: an active pass that still needs records and has none buffered is the pass
  // open on the prior stream, and a discard under a started pass follows a reported fault.
  helper_prior_buffer :
  assert property (@(posedge clk) !rst_n || (u_det_seq.u_prior.full <= 2'd2 &&
                   u_det_seq.u_prior.wr_slot == (u_det_seq.u_prior.rd_slot ^ u_det_seq.u_prior.full[0]) &&
                   (!u_det_seq.u_prior.open || (!u_det_seq.u_prior.beat &&
                   !u_det_seq.u_prior.pass_two_beats)) &&
                   (!ref_active || u_det_seq.pkt_prior == ref_prior)));

  helper_prior_open :
  assert property (@(posedge clk) !rst_n ||
                   !(ref_active && ref_prior && !u_det_seq.pkt_cut && u_det_seq.u_prior.full == '0) ||
                   (u_det_seq.u_prior.open && !u_det_seq.u_prior.on_head &&
                   u_det_seq.u_prior.pass_id == ref_pkt_id));

  // The prior side's position in the active pass leads the vector count by the records
  // buffered. Once the active pass is closed on the prior side, its remaining records are all
  // buffered, possibly with records of the pass opened ahead behind them.
  typedef struct packed {
    logic [SC_W-1:0]  sc;
    logic [SYM_W-1:0] sym;
    logic             done;
  } position_t;

  function automatic position_t advance(input position_t at, input logic [SC_CNT_W-1:0] num_sc,
                                        input logic [SYM_W-1:0] num_sym);
    position_t next;
    next = at;
    if (SC_CNT_W'(at.sc) + 1'b1 == num_sc) begin
      next.sc = '0;
      next.sym = at.sym + 1'b1;
      if ((SYM_W + 1)'(at.sym) + 1'b1 == (SYM_W + 1)'(num_sym)) next.done = 1'b1;
    end else begin
      next.sc = at.sc + 1'b1;
    end
    return next;
  endfunction

  logic [1:0] ghost_ahead;  // buffered records of the pass opened ahead
  position_t  vec_at;
  position_t vec_ahead1;
  position_t vec_ahead2;
  position_t prior_expect;

  always_comb begin
    vec_at = '{sc: ref_sc, sym: ref_sym, done: 1'b0};
    vec_ahead1 = advance(vec_at, ref_num_sc, ref_num_sym);
    vec_ahead2 = vec_ahead1.done ? vec_ahead1 : advance(vec_ahead1, ref_num_sc, ref_num_sym);
    unique case (u_det_seq.u_prior.full - ghost_ahead)
      2'd0: prior_expect = vec_at;
      2'd1: prior_expect = vec_ahead1;
      default: prior_expect = vec_ahead2;
    endcase
  end

  // The prior side's own counters, and a pass opened ahead has at most two records taken.
  position_t ahead_at0;
  position_t ahead_at1;
  position_t ahead_at2;

  always_comb begin
    ahead_at0 = '0;
    ahead_at1 = advance(ahead_at0, u_det_seq.u_prior.pass_num_sc, u_det_seq.u_prior.pass_num_sym);
    ahead_at2 = advance(ahead_at1, u_det_seq.u_prior.pass_num_sc, u_det_seq.u_prior.pass_num_sym);
  end

  // Records of the pass opened ahead sit behind those of the active pass in the buffer.
  logic [1:0] ahead_position;  // records taken by the open pass opened ahead
  logic [1:0] active_records;
  logic       active_needs;  // the active pass still takes records
  logic       active_last_cut;  // the newest buffered record of the active pass is cut
  logic       older_cut;  // a cut record with a record of the same pass behind it

  always_ff @(posedge clk) begin
    if (!rst_n || det_ctrl.head_take) ghost_ahead <= '0;
    else if (u_det_seq.u_prior.entry_end && u_det_seq.u_prior.on_head) ghost_ahead <= ghost_ahead + 1'b1;
  end

  always_comb begin
    ahead_position = 2'd3;
    if (u_det_seq.u_prior.sc == ahead_at0.sc && u_det_seq.u_prior.sym == ahead_at0.sym)
      ahead_position = 2'd0;
    else if (!ahead_at1.done && u_det_seq.u_prior.sc == ahead_at1.sc &&
             u_det_seq.u_prior.sym == ahead_at1.sym)
      ahead_position = 2'd1;
    else if (!ahead_at2.done && u_det_seq.u_prior.sc == ahead_at2.sc &&
             u_det_seq.u_prior.sym == ahead_at2.sym)
      ahead_position = 2'd2;
    active_needs = ref_active && ref_prior && !u_det_seq.pkt_cut;
    active_records = u_det_seq.u_prior.full - ghost_ahead;
    active_last_cut = active_records != '0 &&
        u_det_seq.u_prior.slot_cut[u_det_seq.u_prior.rd_slot ^ (active_records == 2'd2)];
    // With two records buffered, the older one is cut only as the last of its pass.
    older_cut = u_det_seq.u_prior.full == 2'd2 && u_det_seq.u_prior.slot_cut[u_det_seq.u_prior.rd_slot] &&
        (active_records == 2'd2 || ghost_ahead == 2'd2);
  end

  helper_prior_ghost :
  assert property (@(posedge clk) !rst_n || (ghost_ahead <= u_det_seq.u_prior.full && !older_cut &&
                   (u_det_seq.u_prior.on_head || ghost_ahead == '0) &&
                   (!(u_det_seq.u_prior.on_head && u_det_seq.u_prior.open) ||
                   (ghost_ahead == ahead_position &&
                   !(ghost_ahead != '0 && u_det_seq.u_prior.slot_cut[!u_det_seq.u_prior.wr_slot]) &&
                   !(ghost_ahead == 2'd2 && u_det_seq.u_prior.slot_cut[u_det_seq.u_prior.wr_slot]))) &&
                   (!(u_det_seq.u_prior.on_head && !u_det_seq.u_prior.open) ||
                   ((ghost_ahead == 2'd1 && (ahead_at1.done !=
                   u_det_seq.u_prior.slot_cut[!u_det_seq.u_prior.wr_slot])) ||
                   (ghost_ahead == 2'd2 && !ahead_at1.done && (ahead_at2.done !=
                   u_det_seq.u_prior.slot_cut[!u_det_seq.u_prior.wr_slot]))))));

  helper_prior_position :
  assert property (@(posedge clk) !rst_n || (!active_needs ? active_records == '0 :
                   ((u_det_seq.u_prior.open && !u_det_seq.u_prior.on_head) ?
                   (!active_last_cut && !prior_expect.done && u_det_seq.u_prior.sc == prior_expect.sc &&
                   u_det_seq.u_prior.sym == prior_expect.sym &&
                   u_det_seq.u_prior.pass_num_sc == ref_num_sc &&
                   u_det_seq.u_prior.pass_num_sym == ref_num_sym) :
                   (active_last_cut ? ((active_records == 2'd1 && !vec_ahead1.done) ||
                   (active_records == 2'd2 && !vec_ahead2.done)) :
                   ((active_records == 2'd1 && vec_ahead1.done) ||
                   (active_records == 2'd2 && !vec_ahead1.done && vec_ahead2.done))))));

  helper_prior_counters :
  assert property (@(posedge clk) !rst_n || !u_det_seq.u_prior.open ||
                   (u_det_seq.u_prior.pass_num_sc != '0 &&
                   u_det_seq.u_prior.pass_num_sc <= SC_CNT_W'(MAX_SUBCARRIERS) &&
                   u_det_seq.u_prior.pass_num_sym != '0 &&
                   SC_CNT_W'(u_det_seq.u_prior.sc) < u_det_seq.u_prior.pass_num_sc &&
                   u_det_seq.u_prior.sym < u_det_seq.u_prior.pass_num_sym &&
                   u_det_seq.u_prior.sc_end == (SC_CNT_W'(u_det_seq.u_prior.sc) + 1'b1 ==
                   u_det_seq.u_prior.pass_num_sc) &&
                   u_det_seq.u_prior.sym_end == ((SYM_W + 1)'(u_det_seq.u_prior.sym) + 1'b1 ==
                   (SYM_W + 1)'(u_det_seq.u_prior.pass_num_sym))));

  helper_prior_ahead_shape :
  assert property (@(posedge clk) !rst_n || !u_det_seq.u_prior.on_head ||
                   (u_det_seq.u_prior.pass_num_sc == head_desc_q.num_sc &&
                   u_det_seq.u_prior.pass_num_sym == head_desc_q.num_sym));

  helper_prior_discard :
  assert property (@(posedge clk) !rst_n || !u_det_seq.u_prior.discard || !prior_clean ||
                   u_det_seq.u_prior.fault_held || det_ctrl.prior_frame_err);

  helper_prior_ahead :
  assert property (@(posedge clk) !rst_n || ((!u_det_seq.u_prior.on_head || (head_held &&
                   head_desc_q.prior && u_det_seq.u_prior.pass_id == head_desc_q.pkt_id)) &&
                   (!u_det_seq.u_prior.fault_held || u_det_seq.u_prior.on_head) &&
                   (!u_det_seq.u_prior.open || u_det_seq.u_prior.on_head ||
                   (ref_active && ref_prior && u_det_seq.u_prior.pass_id == ref_pkt_id && !u_det_seq.pkt_cut &&
                   !(u_det_seq.u_prior.full != '0 && u_det_seq.u_prior.slot_cut[u_det_seq.u_prior.rd_slot]) &&
                   !(u_det_seq.u_prior.full == 2'd2 &&
                   u_det_seq.u_prior.slot_cut[!u_det_seq.u_prior.rd_slot])))));

  helper_abort_release :
  assert property (@(posedge clk) !rst_n || ((!det_ctrl.abort_hit && !u_det_seq.abort_release) ||
                   drain_open[u_det_seq.abort_bank]));

endmodule
