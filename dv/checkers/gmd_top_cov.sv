// Functional cover points of gmd_top, bound to the top.
module gmd_top_cov
  import gmd_pkg::*;
  import gmd_job_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // DESCRIPTORS AND QUEUES
    input logic                start,
    input desc_t               desc_head,
    input logic                push_cmd,
    input desc_t               staged_desc,
    input logic                desc_dup_hit,
    input logic                order_dup_hit,
    input logic                desc_full,
    input logic                desc_empty,
    input logic [LEVEL_W-1:0]  started,
    input logic                cmpl_full,
    input logic                cmpl_empty,

    // ABORTS
    input logic                abort_cmd,
    input logic                abort_stage_det,
    input logic [PKT_ID_W-1:0] abort_id,
    input logic                input_active,
    input logic [PKT_ID_W-1:0] input_id,
    input logic                chan_done,
    input logic                desc_find_hit,
    input logic                desc_find_marked,
    input logic                waiting_hit,
    input logic                taken_hit,
    input logic                find_aborted,
    input logic                det_open,
    input logic [ENTRY_W-1:0]  find_entry,
    input logic [ENTRY_W-1:0]  det_entry,
    input logic                vec_done,

    // BANKS AND OUTPUT
    input bank_state_e [BANKS-1:0] bank_state,
    input logic                head_take,
    input logic                head_drain,
    input logic                head_bank,
    input logic                credit_ok,
    input logic                m_axis_llr_tvalid,
    input logic                m_axis_llr_tready,

    // RECORDS
    input logic                                          mmse_valid,
    input logic                                          mmse_ill,
    input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] mmse_llr,
    input logic                                          drsd_valid,
    input logic                                          drsd_ill,
    input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] drsd_llr,

    // DRSD CANDIDATES
    input logic                                     cand_valid,
    input logic [gmd_drsd_pkg::MAX_CANDS-1:0]       cand_mask,

    // CHAINS
    input logic                order_alloc,
    input desc_t               alloc_desc,
    input desc_t               head_desc,
    input logic                chain_err,
    input logic                name_hit,
    input logic                source_found,
    input logic                source_released,
    input logic                source_end,
    input logic                both_open,
    input logic                way_out,
    input logic                release_hit,
    input logic                release_miss,
    input logic                release_running,
    input logic                release_queued,
    input logic                abort_release,
    input logic                drained_end,
    input logic [BANKS-1:0]    unretain,
    input logic                cmpl_push,
    input cmpl_t               cmpl_entry,

    // PRIOR STREAM
    input logic                vec_take,
    input logic                need_prior,
    input logic                two_beats,
    input logic                prior_early,
    input logic                prior_missing,
    input logic                drsd_det_valid,
    input prior_rec_t          drsd_det_prior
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

  localparam logic [LLR_W-1:0] LLR_TOP = LLR_W'(127);
  localparam logic [LLR_W-1:0] LLR_BOTTOM = LLR_W'(-127);

  typedef enum logic [2:0] {
    PHASE_QUEUED,
    PHASE_INPUT,
    PHASE_WAITING,
    PHASE_DETECTION,
    PHASE_RETIRING,
    PHASE_NONE
  } phase_e;

  function automatic logic has_llr(logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr,
                                   logic [LLR_W-1:0] value);
    for (int lane = 0; lane < LANES; lane++)
      for (int bit_index = 0; bit_index < MAX_SYM_BITS; bit_index++)
        if (llr[lane][bit_index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // PACKET SHAPES
  // Bin k of a shape point counts packets with k receive antennas more than streams.
  covergroup cg_top_shape with function sample (mode_e mode, int streams, int rx);
    cp_mmse_s1: coverpoint rx iff (mode == MODE_MMSE && streams == 1) { bins rx[] = {[1:NUM_RX]}; }
    cp_mmse_s2: coverpoint rx iff (mode == MODE_MMSE && streams == 2) { bins rx[] = {[2:NUM_RX]}; }
    cp_mmse_s3: coverpoint rx iff (mode == MODE_MMSE && streams == 3) { bins rx[] = {[3:NUM_RX]}; }
    cp_mmse_s4: coverpoint rx iff (mode == MODE_MMSE && streams == 4) { bins rx[] = {[4:NUM_RX]}; }
    cp_mmse_s5: coverpoint rx iff (mode == MODE_MMSE && streams == 5) { bins rx[] = {[5:NUM_RX]}; }
    cp_mmse_s6: coverpoint rx iff (mode == MODE_MMSE && streams == 6) { bins rx[] = {[6:NUM_RX]}; }
    cp_mmse_s7: coverpoint rx iff (mode == MODE_MMSE && streams == 7) { bins rx[] = {[7:NUM_RX]}; }
    cp_mmse_s8: coverpoint rx iff (mode == MODE_MMSE && streams == 8) { bins rx[] = {[8:NUM_RX]}; }
    cp_drsd_s1: coverpoint rx iff (mode == MODE_DRSD && streams == 1) { bins rx[] = {[1:NUM_RX]}; }
    cp_drsd_s2: coverpoint rx iff (mode == MODE_DRSD && streams == 2) { bins rx[] = {[2:NUM_RX]}; }
    cp_drsd_s3: coverpoint rx iff (mode == MODE_DRSD && streams == 3) { bins rx[] = {[3:NUM_RX]}; }
    cp_drsd_s4: coverpoint rx iff (mode == MODE_DRSD && streams == 4) { bins rx[] = {[4:NUM_RX]}; }
  endgroup

  covergroup cg_top_qam with function sample (mode_e mode, qam_e qam);
    cp_mmse: coverpoint qam iff (mode == MODE_MMSE) {
      bins qpsk = {QAM_4}; bins qam16 = {QAM_16}; bins qam64 = {QAM_64};
      bins qam256 = {QAM_256}; bins qam1024 = {QAM_1024};
    }
    cp_drsd: coverpoint qam iff (mode == MODE_DRSD) {
      bins qpsk = {QAM_4}; bins qam16 = {QAM_16}; bins qam64 = {QAM_64};
    }
  endgroup

  cg_top_shape shape_cov = new();
  cg_top_qam qam_cov = new();

  always_ff @(posedge clk) begin
    if (rst_n && start) begin
      shape_cov.sample(desc_head.mode, int'(desc_head.num_streams), int'(desc_head.num_rx));
      for (int s = 0; s < MAX_STREAMS; s++)
        if (s < int'(desc_head.num_streams)) qam_cov.sample(desc_head.mode, qam_e'(desc_head.qam[s]));
    end
  end

  // COUNTER-HYPOTHESES
  logic drsd_has_64;

  always_comb begin
    drsd_has_64 = 1'b0;
    for (int s = 0; s < MAX_STREAMS; s++)
      if (s < int'(desc_head.num_streams) && desc_head.qam[s] == QAM_64) drsd_has_64 = 1'b1;
  end

  counter_hyp_on :
  cover property (@(posedge clk) disable iff (!armed)
                  start && desc_head.mode == MODE_DRSD && drsd_has_64 && desc_head.counter_hyp);
  counter_hyp_off :
  cover property (@(posedge clk) disable iff (!armed)
                  start && desc_head.mode == MODE_DRSD && drsd_has_64 && !desc_head.counter_hyp);

  // DESCRIPTOR ERRORS
  // Each rule of the descriptor check, seen on a push whatever the other fields hold.
  logic staged_qam_none;
  logic staged_qam_over;
  logic staged_drsd_qam;

  always_comb begin
    staged_qam_none = 1'b0;
    staged_qam_over = 1'b0;
    staged_drsd_qam = 1'b0;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (s < int'(staged_desc.num_streams)) begin
        if (staged_desc.qam[s] == QAM_NONE) staged_qam_none = 1'b1;
        if (staged_desc.qam[s] > QAM_1024) staged_qam_over = 1'b1;
        if (staged_desc.qam[s] inside {QAM_256, QAM_1024}) staged_drsd_qam = 1'b1;
      end
    end
  end

  err_streams_zero :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && staged_desc.num_streams == '0);
  err_streams_over :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.num_streams > STREAM_CNT_W'(NUM_STREAMS));
  err_rx_below_streams :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.num_rx < staged_desc.num_streams);
  err_rx_over :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.num_rx > STREAM_CNT_W'(NUM_RX));
  err_qam_none :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && staged_qam_none);
  err_qam_over :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && staged_qam_over);
  err_sc_zero :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && staged_desc.num_sc == '0);
  err_sc_over :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.num_sc > SC_CNT_W'(MAX_SUBCARRIERS));
  err_sym_zero :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && staged_desc.num_sym == '0);
  err_drsd_streams :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.mode == MODE_DRSD
                  && staged_desc.num_streams > STREAM_CNT_W'(DRSD_MAX_STREAMS));
  err_drsd_qam :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.mode == MODE_DRSD && staged_drsd_qam);
  err_dup_queued :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && desc_dup_hit);
  err_dup_started :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && order_dup_hit);
  err_overflow :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && desc_full && !start);

  // QUEUES
  desc_queue_full :
  cover property (@(posedge clk) disable iff (!armed) desc_full);
  desc_queue_empties :
  cover property (@(posedge clk) disable iff (!armed) !desc_empty ##1 desc_empty);
  order_queue_full :
  cover property (@(posedge clk) disable iff (!armed) started == LEVEL_W'(DESC_DEPTH));
  order_queue_empties :
  cover property (@(posedge clk) disable iff (!armed) started != '0 ##1 started == '0);
  cmpl_queue_full :
  cover property (@(posedge clk) disable iff (!armed) cmpl_full);
  cmpl_queue_empties :
  cover property (@(posedge clk) disable iff (!armed) !cmpl_empty ##1 cmpl_empty);

  // ABORTS
  // The phase is that of the named packet when the abort write acts.
  phase_e abort_phase;

  always_comb begin
    if (desc_find_hit && !desc_find_marked) abort_phase = PHASE_QUEUED;
    else if (input_active && input_id == abort_id && !chan_done) abort_phase = PHASE_INPUT;
    else if (waiting_hit && !find_aborted) abort_phase = PHASE_WAITING;
    else if (taken_hit && !find_aborted && det_open && find_entry == det_entry && !vec_done)
      abort_phase = PHASE_DETECTION;
    else if (taken_hit && !find_aborted) abort_phase = PHASE_RETIRING;
    else abort_phase = PHASE_NONE;
  end

  covergroup cg_top_abort with function sample (logic det_stage, phase_e phase);
    cp_stage: coverpoint det_stage { bins pre = {1'b0}; bins det = {1'b1}; }
    cp_phase: coverpoint phase {
      bins queued = {PHASE_QUEUED}; bins input_stream = {PHASE_INPUT};
      bins waiting = {PHASE_WAITING}; bins detection = {PHASE_DETECTION};
      bins retiring = {PHASE_RETIRING}; bins none = {PHASE_NONE};
    }
    x_stage_phase: cross cp_stage, cp_phase;
  endgroup

  cg_top_abort abort_cov = new();

  always_ff @(posedge clk) begin
    if (rst_n && abort_cmd) abort_cov.sample(abort_stage_det, abort_phase);
  end

  // BANKS AND OUTPUT
  bank_swap_other_busy :
  cover property (@(posedge clk) disable iff (!armed)
                  head_take && !head_drain && bank_state[!head_bank] != BANK_FREE);
  output_held_at_limit :
  cover property (@(posedge clk) disable iff (!armed)
                  !credit_ok && m_axis_llr_tvalid && !m_axis_llr_tready);

  // RECORD FLAGS AND CLIPPED LLRS
  mmse_ill_record :
  cover property (@(posedge clk) disable iff (!armed) mmse_valid && mmse_ill);
  drsd_ill_record :
  cover property (@(posedge clk) disable iff (!armed) drsd_valid && drsd_ill);
  mmse_llr_top :
  cover property (@(posedge clk) disable iff (!armed) mmse_valid && has_llr(mmse_llr, LLR_TOP));
  mmse_llr_bottom :
  cover property (@(posedge clk) disable iff (!armed) mmse_valid && has_llr(mmse_llr, LLR_BOTTOM));
  drsd_llr_top :
  cover property (@(posedge clk) disable iff (!armed) drsd_valid && has_llr(drsd_llr, LLR_TOP));
  drsd_llr_bottom :
  cover property (@(posedge clk) disable iff (!armed) drsd_valid && has_llr(drsd_llr, LLR_BOTTOM));

  // DRSD CANDIDATES
  covergroup cg_top_cands with function sample (int count);
    cp_count: coverpoint count { bins c16 = {16}; bins c17 = {17}; bins c18 = {18}; }
  endgroup

  cg_top_cands cand_cov = new();

  always_ff @(posedge clk) begin
    if (rst_n && cand_valid) cand_cov.sample($countones(cand_mask));
  end


  // CHAINS
  repass_start :
  cover property (@(posedge clk) disable iff (!armed) order_alloc && alloc_desc.repass);
  retained_take :
  cover property (@(posedge clk) disable iff (!armed)
                  head_take && !head_drain && head_desc.repass);
  release_idle_chain :
  cover property (@(posedge clk) disable iff (!armed) release_hit && !release_running);
  release_running_pass :
  cover property (@(posedge clk) disable iff (!armed) release_hit && release_running);
  release_queued_pass :
  cover property (@(posedge clk) disable iff (!armed) release_hit && release_queued);
  release_by_abort :
  cover property (@(posedge clk) disable iff (!armed) abort_release);
  release_by_drained_end :
  cover property (@(posedge clk) disable iff (!armed) drained_end);
  release_missed :
  cover property (@(posedge clk) disable iff (!armed) release_miss);
  retained_bank_freed :
  cover property (@(posedge clk) disable iff (!armed) |unretain);
  completion_drained :
  cover property (@(posedge clk) disable iff (!armed)
                  cmpl_push && cmpl_entry.outcome == OUTCOME_DRAINED);
  completion_retained :
  cover property (@(posedge clk) disable iff (!armed) cmpl_push && cmpl_entry.retained);

  // CHAIN REFUSALS
  refuse_open_name :
  cover property (@(posedge clk) disable iff (!armed) push_cmd && chain_err && name_hit);
  refuse_repass_no_chain :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && chain_err && staged_desc.repass && !source_found);
  refuse_repass_released :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && chain_err && staged_desc.repass && source_found && source_released);
  refuse_repass_end :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && chain_err && staged_desc.repass && source_found && source_end);
  refuse_keep_two_chains :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && chain_err && !staged_desc.repass && staged_desc.keep && both_open);
  refuse_first_two_chains :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && chain_err && !staged_desc.repass && both_open && !way_out);
  refuse_prior_scale_zero :
  cover property (@(posedge clk) disable iff (!armed)
                  push_cmd && staged_desc.prior && staged_desc.llr_scale == '0);


  // PRIOR STREAM
  prior_mmse_first_pass :
  cover property (@(posedge clk) disable iff (!armed)
                  order_alloc && alloc_desc.prior && !alloc_desc.repass && alloc_desc.mode == MODE_MMSE);
  prior_mmse_repass :
  cover property (@(posedge clk) disable iff (!armed)
                  order_alloc && alloc_desc.prior && alloc_desc.repass && alloc_desc.mode == MODE_MMSE);
  prior_one_beat_record :
  cover property (@(posedge clk) disable iff (!armed) vec_take && need_prior && !two_beats);
  prior_two_beat_record :
  cover property (@(posedge clk) disable iff (!armed) vec_take && need_prior && two_beats);
  prior_early_tlast :
  cover property (@(posedge clk) disable iff (!armed) prior_early);
  prior_missing_tlast :
  cover property (@(posedge clk) disable iff (!armed) prior_missing);
  drsd_nonzero_prior :
  cover property (@(posedge clk) disable iff (!armed) drsd_det_valid && drsd_det_prior != '0);

endmodule

bind gmd_top gmd_top_cov #(
    .NUM_RX(NUM_RX),
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_SUBCARRIERS(MAX_SUBCARRIERS),
    .LANES(LANES)
) u_top_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (u_job_ctrl.start),
    .desc_head        (u_job_ctrl.desc_head),
    .push_cmd         (u_job_ctrl.push_cmd),
    .staged_desc      (u_job_ctrl.staged_desc),
    .desc_dup_hit     (u_job_ctrl.desc_dup_hit),
    .order_dup_hit    (u_job_ctrl.order_dup_hit),
    .desc_full        (u_job_ctrl.desc_full),
    .desc_empty       (u_job_ctrl.desc_empty),
    .started          (u_job_ctrl.started),
    .cmpl_full        (u_job_ctrl.cmpl_full),
    .cmpl_empty       (u_job_ctrl.cmpl_empty),
    .abort_cmd        (u_job_ctrl.abort_cmd),
    .abort_stage_det  (u_job_ctrl.abort_stage_det),
    .abort_id         (u_job_ctrl.abort_id),
    .input_active     (u_job_ctrl.input_active),
    .input_id         (u_job_ctrl.input_id),
    .chan_done        (pre_ctrl.chan_done),
    .desc_find_hit    (u_job_ctrl.desc_find_hit),
    .desc_find_marked (u_job_ctrl.desc_find_marked),
    .waiting_hit      (u_job_ctrl.waiting_hit),
    .taken_hit        (u_job_ctrl.taken_hit),
    .find_aborted     (u_job_ctrl.find_aborted),
    .det_open         (u_job_ctrl.det_open),
    .find_entry       (u_job_ctrl.find_entry),
    .det_entry        (u_job_ctrl.det_entry),
    .vec_done         (det_ctrl.vec_done),
    .bank_state       (u_job_ctrl.bank_state),
    .head_take        (det_ctrl.head_take),
    .head_drain       (det_ctrl.head_drain),
    .head_bank        (det_ctrl.head_bank),
    .credit_ok        (u_det_seq.credit_ok),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .mmse_valid       (demap_llr.valid),
    .mmse_ill         (demap_llr.ill),
    .mmse_llr         (demap_llr.llr),
    .drsd_valid       (drsd_llr.valid),
    .drsd_ill         (drsd_llr.ill),
    .drsd_llr         (drsd_llr.llr),
    .cand_valid       (drsd_cand.valid),
    .cand_mask        (drsd_cand.cand_valid),
    .order_alloc      (u_job_ctrl.u_order.alloc),
    .alloc_desc       (u_job_ctrl.u_order.alloc_desc),
    .head_desc        (det_ctrl.head_desc),
    .chain_err        (u_job_ctrl.u_chains.chain_err),
    .name_hit         (u_job_ctrl.u_chains.name_hit),
    .source_found     (u_job_ctrl.u_chains.source_found),
    .source_released  (u_job_ctrl.u_chains.slots[u_job_ctrl.u_chains.source_slot].released),
    .source_end       (u_job_ctrl.u_chains.slots[u_job_ctrl.u_chains.source_slot].end_queued),
    .both_open        (u_job_ctrl.u_chains.both_open),
    .way_out          (u_job_ctrl.u_chains.way_out),
    .release_hit      (u_job_ctrl.u_chains.release_hit),
    .release_miss     (u_job_ctrl.u_chains.release_miss),
    .release_running  (u_job_ctrl.u_chains.slots[u_job_ctrl.u_chains.release_slot].running != '0),
    .release_queued   (u_job_ctrl.u_chains.slots[u_job_ctrl.u_chains.release_slot].queued != '0),
    .abort_release    (u_job_ctrl.u_chains.abort_release),
    .drained_end      (u_job_ctrl.drained_end),
    .unretain         (u_job_ctrl.u_chains.unretain),
    .cmpl_push        (u_job_ctrl.order_retire),
    .cmpl_entry       (u_job_ctrl.cmpl_entry),
    .vec_take         (u_det_seq.take),
    .need_prior       (u_det_seq.need_prior),
    .two_beats        (u_det_seq.pkt_two_beats),
    .prior_early      (u_det_seq.u_prior.early),
    .prior_missing    (u_det_seq.u_prior.missing),
    .drsd_det_valid   (drsd_det.valid),
    .drsd_det_prior   (drsd_det.prior)
);

// Empty bit partitions of DRSD records with a prior, bound to the minimum tracker.
module gmd_min_tracker_cov #(
    parameter int unsigned SLOTS = 6,
    parameter int unsigned BIAS_W = 10
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               valid,
    input logic [SLOTS-1:0]                   found_one,
    input logic [SLOTS-1:0]                   found_zero,
    input logic [SLOTS-1:0][BIAS_W-1:0]       bias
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

  // The bias is 1 - 2 L_A, so any other value than 1 is a non-zero prior.
  logic empty_with_prior;

  always_comb begin
    empty_with_prior = 1'b0;
    for (int j = 0; j < SLOTS; j++)
      if ((found_one[j] != found_zero[j]) && bias[j] != BIAS_W'(1)) empty_with_prior = 1'b1;
  end

  empty_partition_with_prior :
  cover property (@(posedge clk) disable iff (!armed) valid && empty_with_prior);

endmodule

bind gmd_min_tracker gmd_min_tracker_cov #(
    .SLOTS (SLOTS),
    .BIAS_W(BIAS_W)
) u_min_tracker_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (valid_q[LLR_STAGE-1]),
    .found_one (found_q[LLR_STAGE-1][1]),
    .found_zero(found_q[LLR_STAGE-1][0]),
    .bias      (bias_q[LLR_STAGE-1])
);
