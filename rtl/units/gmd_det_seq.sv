// Detection sequencer: vector counting, priors, state reads, path choice, credits and ABORT.DET.
module gmd_det_seq
  import gmd_pkg::*;
  import gmd_drsd_pkg::VEC_PERIOD;
  import gmd_drsd_pkg::PAIR_VEC_PERIOD;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    // verilator lint_off UNUSEDPARAM
    // Counts come from the descriptor, but every detection unit takes the same build parameters.
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned CREDITS = 128,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic               [AXIS_W-1:0] s_axis_vec_tdata,
    input  logic                            s_axis_vec_tvalid,
    output logic                            s_axis_vec_tready,
    input  logic                            s_axis_vec_tlast,
    input  logic [        PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input  logic                            s_axis_prior_tvalid,
    output logic                            s_axis_prior_tready,
    input  logic                            s_axis_prior_tlast,
           gmd_det_ctrl_if.seq              ctrl,
           gmd_state_rd_if.seq              rd,
           gmd_det_if.src                   det,
           gmd_det_if.src                   drsd_det,
           gmd_llr_if.src                   erase,
           gmd_credit_if.seq                credit
);

  localparam int unsigned STATE_RD_LAT = 3;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PATHS = 3;
  localparam int unsigned Y_W = NUM_RX * CPLX_W;
  localparam int unsigned HOLD_W = $clog2(PAIR_VEC_PERIOD);
  localparam int unsigned REC_BEATS = (NUM_STREAMS * MAX_SYM_BITS > LLR_LANES) ? 2 : 1;
  localparam int unsigned PAIR_W = 6;  // LLR pairs before a stream in the record, up to 35

  typedef logic [NUM_RX-1:0][CPLX_W-1:0] vec_t;
  typedef logic [MAX_STREAMS-1:0][PAIR_W-1:0] offsets_t;
  typedef logic [MAX_STREAMS-1:0][2:0] axis_bits_t;

  // Record length from the descriptor as a balanced adder tree, so it fits one cycle.
  function automatic logic [REC_LLR_W-1:0] record_llrs(input logic [MAX_STREAMS-1:0][QAM_W-1:0] qam,
                                                       input logic [STREAM_CNT_W-1:0] num_streams);
    logic [  MAX_STREAMS-1:0][3:0] stream_llrs;
    logic [MAX_STREAMS/2-1:0][4:0] pair_llrs;
    logic [MAX_STREAMS/4-1:0][5:0] quad_llrs;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      stream_llrs[s] = (s < num_streams) ? {qam_axis_bits(qam[s]), 1'b0} : 4'd0;
    end
    for (int p = 0; p < MAX_STREAMS / 2; p++) begin
      pair_llrs[p] = 5'(stream_llrs[2*p]) + 5'(stream_llrs[2*p+1]);
    end
    for (int q = 0; q < MAX_STREAMS / 4; q++) begin
      quad_llrs[q] = 6'(pair_llrs[2*q]) + 6'(pair_llrs[2*q+1]);
    end
    return REC_LLR_W'(quad_llrs[0]) + REC_LLR_W'(quad_llrs[1]);
  endfunction

  function automatic axis_bits_t stream_bits(input logic [MAX_STREAMS-1:0][QAM_W-1:0] qam,
                                             input logic [STREAM_CNT_W-1:0] num_streams);
    axis_bits_t bits;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      bits[s] = (s < num_streams) ? qam_axis_bits(qam[s]) : 3'd0;
    end
    return bits;
  endfunction

  // Where each stream starts in the record, in LLR pairs, as a three-level parallel prefix sum.
  function automatic offsets_t stream_offsets(input axis_bits_t bits);
    offsets_t level1;
    offsets_t level2;
    offsets_t level4;
    offsets_t offsets;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      level1[s] = PAIR_W'(bits[s]) + ((s >= 1) ? PAIR_W'(bits[s-1]) : '0);
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      level2[s] = level1[s] + ((s >= 2) ? level1[s-2] : '0);
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      level4[s] = level2[s] + ((s >= 4) ? level2[s-4] : '0);
    end
    offsets[0] = '0;
    for (int s = 1; s < MAX_STREAMS; s++) begin
      offsets[s] = level4[s-1];
    end
    return offsets;
  endfunction

  // Record lanes to [stream][slot]. Stream s starts at most 5s pairs in, so its selector has
  // 5s + 1 inputs. Slots past the stream's 2c LLRs are zero, and -128 is passed on as -127.
  function automatic prior_rec_t unpack_record(
      input logic [REC_BEATS*LLR_LANES-1:0][LLR_W-1:0] lanes, input offsets_t offsets,
      input axis_bits_t bits);
    prior_rec_t rec;
    rec = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int k = 0; k <= 5 * s; k++) begin
        if (offsets[s] == PAIR_W'(k)) begin
          for (int j = 0; j < MAX_SYM_BITS; j++) rec[s][j] = lanes[2*k+j];
        end
      end
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (j >= 2 * bits[s]) rec[s][j] = '0;
        else if (rec[s][j] == 8'h80) rec[s][j] = 8'h81;
      end
    end
    return rec;
  endfunction

  // PACKET CONTEXT
  logic active;  // packet started with vectors left
  logic [PKT_ID_W-1:0] pkt_id;
  logic [STREAM_CNT_W-1:0] pkt_streams;
  logic [MAX_STREAMS-1:0][QAM_W-1:0] pkt_qam;
  logic                              pkt_counter_hyp;
  logic [LLR_SCALE_W-1:0] pkt_scale;
  logic [SC_CNT_W-1:0] pkt_num_sc;
  logic [SYM_W-1:0] pkt_num_sym;
  logic pkt_bank;
  logic pkt_erase;  // drain or hit by ABORT.DET
  logic pkt_drsd;
  logic pkt_pair;  // DRSD pair form
  logic [REC_LLR_W-1:0] head_llrs;
  logic [REC_LLR_W-1:0] pkt_llrs;
  logic pkt_two_beats;
  logic pkt_prior;
  logic pkt_cut;  // the pass's prior stream ended early, the rest get zero priors
  axis_bits_t pkt_bits;
  offsets_t pkt_offsets;
  logic [SC_W-1:0] sc;
  logic [SYM_W-1:0] sym;
  logic sc_end;
  logic sym_end;
  logic first;

  // FLOW CONTROL
  logic [CREDIT_W-1:0] credits;
  logic [PATHS-1:0][CREDIT_W-1:0] inflight;
  logic credit_ok;
  logic path_clear;
  logic inflight_pair;  // form of the DRSD records in flight
  logic form_clear;
  logic take;
  logic vec_last;
  path_e take_path;
  logic [HOLD_W-1:0] hold;  // cycles before the next take
  logic need_prior;
  logic prior_ready;

  // ABORT
  logic abort_match;
  logic abort_release;
  logic abort_bank;

  // PRIOR STREAM
  logic rec_ready;
  logic rec_cut;
  logic rec_zero;
  logic rec_pop;
  logic [REC_BEATS-1:0][PRIOR_BEAT_W-1:0] popped;
  prior_rec_t prior_mid;  // second and third cycle after the take
  prior_rec_t prior_out;  // fourth and fifth

  // ISSUE STAGE
  logic s1_valid;
  logic s1_prior;
  logic s1_half;
  logic s1_erase;
  logic s1_drsd;
  logic s1_bank;
  vec_t s1_y;
  vec_tag_t s1_tag;

  // READ DELAY LINE
  logic [STATE_RD_LAT-1:0] dl_valid;
  logic [STATE_RD_LAT-1:0] dl_half;
  logic [STATE_RD_LAT-1:0] dl_erase;
  logic [STATE_RD_LAT-1:0] dl_drsd;
  vec_t dl_y[STATE_RD_LAT];
  vec_tag_t dl_tag[STATE_RD_LAT];

  // VECTOR ACCEPT
  assign vec_last = sc_end && sym_end;
  assign credit_ok = (credits > CREDIT_W'(1)) || (!pkt_two_beats && credits != '0);
  assign take_path = pkt_erase ? PATH_ERASE : pkt_drsd ? PATH_DRSD : PATH_MMSE;
  assign path_clear = (take_path == PATH_MMSE || inflight[PATH_MMSE] == '0) &&
      (take_path == PATH_DRSD || inflight[PATH_DRSD] == '0) &&
      (take_path == PATH_ERASE || inflight[PATH_ERASE] == '0);
  assign form_clear = take_path != PATH_DRSD || inflight[PATH_DRSD] == '0 ||
      inflight_pair == pkt_pair;
  assign need_prior = pkt_prior && !pkt_cut;
  assign prior_ready = !need_prior || rec_ready;
  assign s_axis_vec_tready = rst_n && active && hold == '0 && credit_ok && path_clear &&
      form_clear && prior_ready;
  assign take = s_axis_vec_tvalid && s_axis_vec_tready;
  assign rec_pop = take && need_prior;

  // The antenna count only matters to preprocessing, and chains only to job control.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_desc;
  assign unused_desc = ^{ctrl.head_desc.num_rx, ctrl.head_desc.keep, ctrl.head_desc.repass,
                         ctrl.head_desc.source_id};
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl.head_take = rst_n && !active && ctrl.head_valid && ctrl.head_ready;
  assign head_llrs = record_llrs(ctrl.head_desc.qam, ctrl.head_desc.num_streams);

  // PACKET START AND COUNTING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (ctrl.head_take) begin
      active <= 1'b1;
    end else if (take && vec_last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.head_take) begin
      pkt_id <= ctrl.head_desc.pkt_id;
      pkt_streams <= ctrl.head_desc.num_streams;
      pkt_qam <= ctrl.head_desc.qam;
      pkt_counter_hyp <= ctrl.head_desc.counter_hyp;
      pkt_scale <= ctrl.head_desc.llr_scale;
      pkt_num_sc <= ctrl.head_desc.num_sc;
      pkt_num_sym <= ctrl.head_desc.num_sym;
      pkt_bank <= ctrl.head_bank;
      pkt_llrs <= head_llrs;
      pkt_two_beats <= head_llrs > REC_LLR_W'(LLR_LANES);
      pkt_prior <= ctrl.head_desc.prior;
      pkt_bits <= stream_bits(ctrl.head_desc.qam, ctrl.head_desc.num_streams);
      pkt_offsets <= stream_offsets(stream_bits(ctrl.head_desc.qam, ctrl.head_desc.num_streams));
      sc <= '0;
      sym <= '0;
      sc_end <= ctrl.head_desc.num_sc == SC_CNT_W'(1);
      sym_end <= ctrl.head_desc.num_sym == SYM_W'(1);
      first <= 1'b1;
    end else if (take) begin
      first <= 1'b0;
      if (sc_end) begin
        sc <= '0;
        sc_end <= pkt_num_sc == SC_CNT_W'(1);
        sym <= sym + 1'b1;
        sym_end <= (SYM_W + 1)'(sym) + (SYM_W + 1)'(2) == (SYM_W + 1)'(pkt_num_sym);
      end else begin
        sc <= sc + 1'b1;
        sc_end <= SC_CNT_W'(sc) + SC_CNT_W'(2) == pkt_num_sc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.head_take) begin
      pkt_cut <= 1'b0;
    end else if (rec_pop && rec_cut) begin
      pkt_cut <= 1'b1;
    end
  end

  // The path flags are reset so that a stale value never steers the path check after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_erase <= 1'b0;
      pkt_drsd  <= 1'b0;
      pkt_pair  <= 1'b0;
    end else if (ctrl.head_take) begin
      pkt_erase <= ctrl.head_drain;
      pkt_drsd  <= ctrl.head_desc.mode == MODE_DRSD;
      pkt_pair  <= (ctrl.head_desc.mode == MODE_DRSD) && ctrl.head_desc.pair;
    end else if (abort_match) begin
      pkt_erase <= 1'b1;
    end
  end

  // VECTOR SPACING
  // MMSE and erasure vectors take two cycles for their halves, a DRSD vector VEC_PERIOD cycles
  // and a pair vector PAIR_VEC_PERIOD.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (take) begin
      if (take_path != PATH_DRSD) hold <= HOLD_W'(1);
      else if (pkt_pair) hold <= HOLD_W'(PAIR_VEC_PERIOD - 1);
      else hold <= HOLD_W'(VEC_PERIOD - 1);
    end else if (hold != '0) begin
      hold <= hold - 1'b1;
    end
  end

  // ABORT.DET
  assign abort_match = ctrl.abort && active && !pkt_erase && (ctrl.abort_id == pkt_id) &&
      !(take && vec_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.abort_hit  <= 1'b0;
      ctrl.abort_miss <= 1'b0;
      abort_release   <= 1'b0;
    end else begin
      ctrl.abort_hit  <= abort_match;
      ctrl.abort_miss <= ctrl.abort && !abort_match;
      abort_release   <= ctrl.abort_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_match) abort_bank <= pkt_bank;
  end

  // PROGRESS AND FRAMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.vec_done  <= 1'b0;
      ctrl.frame_err <= 1'b0;
    end else begin
      ctrl.vec_done  <= take && vec_last;
      ctrl.frame_err <= take && (s_axis_vec_tlast != vec_last);
    end
  end

  always_ff @(posedge clk) begin
    if (take) ctrl.frame_err_id <= pkt_id;
  end

  assign ctrl.bank_release = abort_release || (s1_valid && s1_half && !s1_erase && s1_tag.last);
  assign ctrl.release_bank = abort_release ? abort_bank : s1_bank;

  // PRIOR STREAM
  gmd_det_prior #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_prior (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_prior_tdata (s_axis_prior_tdata),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(s_axis_prior_tready),
      .s_axis_prior_tlast (s_axis_prior_tlast),
      .head_valid         (ctrl.head_valid),
      .head_prior         (ctrl.head_desc.prior),
      .head_id            (ctrl.head_desc.pkt_id),
      .head_num_sc        (ctrl.head_desc.num_sc),
      .head_num_sym       (ctrl.head_desc.num_sym),
      .head_two_beats     (head_llrs > REC_LLR_W'(LLR_LANES)),
      .head_take          (ctrl.head_take),
      .rec_ready          (rec_ready),
      .rec_cut            (rec_cut),
      .rec_zero           (rec_zero),
      .rec_pop            (rec_pop),
      .popped             (popped),
      .frame_err          (ctrl.prior_frame_err),
      .frame_err_id       (ctrl.prior_frame_err_id)
  );

  // CREDITS AND IN-FLIGHT RECORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(CREDITS);
    end else begin
      credits <= credits + CREDIT_W'(credit.beat_return) -
          (take ? (pkt_two_beats ? CREDIT_W'(2) : CREDIT_W'(1)) : '0);
    end
  end

  // The assembler reports a DRSD record without its form, so the form of the DRSD records in
  // flight is kept here. A take of the other form waits for them all to retire.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_pair <= 1'b0;
    end else if (take && take_path == PATH_DRSD) begin
      inflight_pair <= pkt_pair;
    end
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_inflight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[p] <= '0;
      end else begin
        inflight[p] <= inflight[p] + CREDIT_W'(take && take_path == path_e'(p)) -
            CREDIT_W'(credit.rec_done && credit.rec_path == path_e'(p));
      end
    end
  end

  // ISSUE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take || (s1_valid && !s1_half);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_half <= 1'b0;
      s1_prior <= rec_pop && !rec_zero;
      s1_erase <= pkt_erase;
      s1_drsd <= take_path == PATH_DRSD;
      s1_bank <= pkt_bank;
      s1_y <= vec_t'(s_axis_vec_tdata[Y_W-1:0]);
      s1_tag.pkt_id <= pkt_id;
      s1_tag.sym <= sym;
      s1_tag.sc <= sc;
      s1_tag.first <= first;
      s1_tag.last <= vec_last;
      s1_tag.erasure <= pkt_erase;
      s1_tag.counter_hyp <= pkt_counter_hyp;
      s1_tag.pair <= pkt_pair;
      s1_tag.num_streams <= pkt_streams;
      s1_tag.qam <= pkt_qam;
      s1_tag.llr_scale <= pkt_scale;
      s1_tag.rec_llrs <= pkt_llrs;
    end else begin
      s1_half <= 1'b1;
    end
  end

  // PRIORS
  // The popped record is unpacked in the cycle after its take and held for two cycles per stage.
  always_ff @(posedge clk) begin
    if (s1_valid && !s1_half) begin
      prior_mid <= s1_prior ? unpack_record(popped, pkt_offsets, pkt_bits) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (dl_valid[1] && !dl_half[1]) prior_out <= prior_mid;
  end

  // STATE READS
  assign rd.req  = s1_valid && !s1_erase;
  assign rd.bank = s1_bank;
  assign rd.sc   = s1_tag.sc;
  assign rd.word = s1_half;

  // READ DELAY LINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dl_valid <= '0;
    end else begin
      dl_valid <= {dl_valid[STATE_RD_LAT-2:0], s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    dl_half[0] <= s1_half;
    dl_erase[0] <= s1_erase;
    dl_drsd[0] <= s1_drsd;
    dl_y[0] <= s1_y;
    dl_tag[0] <= s1_tag;
    for (int i = 1; i < STATE_RD_LAT; i++) begin
      dl_half[i] <= dl_half[i-1];
      dl_erase[i] <= dl_erase[i-1];
      dl_drsd[i] <= dl_drsd[i-1];
      dl_y[i] <= dl_y[i-1];
      dl_tag[i] <= dl_tag[i-1];
    end
  end

  // OUTPUTS
  // Both detection ports carry the same halves, and only their valids tell the paths apart.
  assign det.valid = rd.rsp_valid && !dl_drsd[STATE_RD_LAT-1];
  assign det.half = dl_half[STATE_RD_LAT-1];
  assign det.y = dl_y[STATE_RD_LAT-1];
  assign det.state = rd.rsp_data;
  assign det.tag = dl_tag[STATE_RD_LAT-1];
  assign det.prior = prior_out;

  assign drsd_det.valid = rd.rsp_valid && dl_drsd[STATE_RD_LAT-1];
  assign drsd_det.half = dl_half[STATE_RD_LAT-1];
  assign drsd_det.y = dl_y[STATE_RD_LAT-1];
  assign drsd_det.state = rd.rsp_data;
  assign drsd_det.tag = dl_tag[STATE_RD_LAT-1];
  assign drsd_det.prior = prior_out;

  assign erase.valid = dl_valid[STATE_RD_LAT-1] && dl_erase[STATE_RD_LAT-1];
  assign erase.half = dl_half[STATE_RD_LAT-1];
  assign erase.llr = '0;
  assign erase.ill = 1'b0;
  assign erase.tag = dl_tag[STATE_RD_LAT-1];

endmodule
