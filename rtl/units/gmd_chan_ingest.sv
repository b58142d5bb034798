// Channel stream intake, noise whitening and block-floating-point row emission.
module gmd_chan_ingest
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                  [AXIS_W-1:0] s_axis_chan_tdata,
    input  logic                               s_axis_chan_tvalid,
    output logic                               s_axis_chan_tready,
    input  logic                               s_axis_chan_tlast,
           gmd_pre_ctrl_if.ingest              ctrl,
           gmd_row_if.src                      rows
);

  localparam int unsigned ROW_W = $clog2(NUM_RX);
  localparam int unsigned WHITE_W = 17;  // U1.16
  localparam int unsigned V_W = 32;  // whitened component, Q1.31
  localparam int unsigned SLOT_ROW_W = NUM_STREAMS * 2 * V_W + WHITE_W + NOISE_W;
  localparam int unsigned GAP_W = $clog2(SC_PERIOD);
  localparam int unsigned SC_IDX_W = $clog2(MAX_SUBCARRIERS);
  localparam logic [P_W-1:0] LAMBDA_MAX = (P_W'(1) << 36) - 1'b1;

  typedef logic signed [IQ_W-1:0] comp_t;
  typedef logic signed [V_W-1:0] white_comp_t;

  // Packet fields that travel with a subcarrier through its slot
  typedef struct packed {
    logic                    bank;
    logic [SC_W-1:0]         sc;
    logic                    last;
    logic [STREAM_CNT_W-1:0] num_rx;
    logic [STREAM_CNT_W-1:0] num_streams;
    logic [ILL_SHIFT_W-1:0]  ill_shift;
    logic                    drsd;
    logic                    pair;
    logic [NOISE_W-1:0]      sigma_min;
    logic [FLOOR_W-1:0]      floor;
  } slot_meta_t;

  // Internal copies of the control interface, also seen by the bound checker
  logic                                                          head_valid;
  logic        [    PKT_ID_W-1:0]                                head_pkt_id;
  logic        [STREAM_CNT_W-1:0]                                head_num_rx;
  logic        [STREAM_CNT_W-1:0]                                head_num_streams;
  logic        [    SC_CNT_W-1:0]                                head_num_sc;
  logic                                                          start;
  logic                                                          abort;
  logic                                                          noise_ready;
  logic                                                          chan_done;
  logic                                                          frame_err;
  logic        [    PKT_ID_W-1:0]                                frame_err_id;
  logic                                                          sc_issue;
  logic                                                          sc_issue_bank;
  logic                                                          row_valid;
  logic        [       ROW_W-1:0]                                row_index;
  logic                                                          row_last;
  pre_tag_t                                                      row_tag;

  // NEXT PACKET
  logic                                                          noise_take;
  logic                                                          noise_pending;
  logic                                                          whiten_done;
  logic        [      NUM_RX-1:0][NOISE_W-1:0]                   noise_beat;
  logic        [      NUM_RX-1:0][WHITE_W-1:0]                   next_white;
  logic        [     NOISE_W-1:0]                                next_sigma_min;
  logic        [      NUM_RX-1:0][NOISE_W-1:0]                   next_var;
  logic        [    PKT_ID_W-1:0]                                next_pkt_id;
  logic        [STREAM_CNT_W-1:0]                                next_num_rx;
  logic        [STREAM_CNT_W-1:0]                                next_num_streams;
  logic                                                          next_drsd;
  logic                                                          next_pair;
  logic        [    SC_CNT_W-1:0]                                next_num_sc;

  // PACKET BEING TAKEN
  logic                                                          pkt_active;  // started, beats remaining
  logic                                                          pkt_discard;
  logic                                                          pkt_bank;  // bank of the most recent start
  logic        [    PKT_ID_W-1:0]                                pkt_id;
  logic        [STREAM_CNT_W-1:0]                                pkt_num_rx;
  logic        [STREAM_CNT_W-1:0]                                pkt_num_streams;
  logic                                                          pkt_drsd;
  logic                                                          pkt_pair;
  logic        [    SC_CNT_W-1:0]                                pkt_num_sc;
  logic        [ ILL_SHIFT_W-1:0]                                pkt_ill_shift;
  logic        [     FLOOR_W-1:0]                                pkt_floor;
  logic        [     NOISE_W-1:0]                                pkt_sigma_min;
  logic        [      NUM_RX-1:0][WHITE_W-1:0]                   pkt_white;
  logic        [       ROW_W-1:0]                                row_count;
  logic        [    SC_IDX_W-1:0]                                sc_count;
  logic                                                          row_is_last;
  logic                                                          sc_is_last;

  logic                                                          beat_take;
  logic                                                          row_take;
  logic                                                          row_keep;
  logic                                                          expect_last;

  // ROW SLOTS
  logic                                                          wr_slot;
  logic                                                          rd_slot;
  logic        [             1:0]                                slot_busy;  // row 0 taken, emission not started
  logic        [             1:0]                                slot_ready;  // exponent and lambda known
  logic        [             1:0]                                slot_squash;
  slot_meta_t  [             1:0]                                slot_meta;
  logic        [             1:0][  EXP_W-1:0]                   slot_exp;
  logic        [             1:0][    P_W-1:0]                   slot_lambda;
  logic        [             1:0][    V_W-2:0]                   slot_or;

  // WHITENING PIPELINE
  logic                                                          a_valid;
  logic                                                          a_slot;
  logic        [       ROW_W-1:0]                                a_row;
  logic                                                          a_last;
  logic        [     WHITE_W-1:0]                                a_white;
  logic        [     NOISE_W-1:0]                                a_var;
  comp_t       [ NUM_STREAMS-1:0][        1:0]                   a_h;
  logic                                                          b_valid;
  logic                                                          b_slot;
  logic        [       ROW_W-1:0]                                b_row;
  logic                                                          b_last;
  logic        [     WHITE_W-1:0]                                b_white;
  logic        [     NOISE_W-1:0]                                b_var;
  white_comp_t [ NUM_STREAMS-1:0][        1:0]                   b_v;
  logic        [         V_W-2:0]                                b_or;
  logic        [         V_W-2:0]                                b_or_slot;

  // EXPONENT AND LAMBDA PIPELINE
  logic                                                          c1_valid;
  logic                                                          c1_slot;
  logic        [         V_W-2:0]                                c1_or;
  logic                                                          c2_valid;
  logic                                                          c2_slot;
  logic        [       EXP_W-1:0]                                c2_exp;
  logic        [       EXP_W-1:0]                                c1_exp;
  logic                                                          c3_valid;
  logic                                                          c3_slot;
  logic        [       EXP_W-1:0]                                c3_exp;
  logic        [            63:0]                                c3_lambda_raw;
  logic        [         P_W-1:0]                                c3_lambda;

  // EMISSION
  logic                                                          emit_go;
  logic                                                          emit_active;
  logic                                                          emit_slot;
  logic        [       ROW_W-1:0]                                emit_row;
  logic        [       GAP_W-1:0]                                gap;
  logic                                                          ram_re;
  logic        [         ROW_W:0]                                ram_raddr;
  logic        [  SLOT_ROW_W-1:0]                                ram_rdata;
  white_comp_t [ NUM_STREAMS-1:0][        1:0]                   ram_v;

  logic        [             3:0]                                e_valid;
  logic        [             3:0][  ROW_W-1:0]                   e_row;
  pre_tag_t    [             3:0]                                e_tag;
  logic        [             3:0]                                e_zero;  // row at or above num_rx
  logic        [STREAM_CNT_W-1:0]                                e_num_rx;
  white_comp_t [ NUM_STREAMS-1:0][        1:0]                   e_shifted;
  logic        [     WHITE_W-1:0]                                e_white_1;
  logic        [     WHITE_W-1:0]                                e_white_2;
  logic        [             3:1][NOISE_W-1:0]                   e_var;
  comp_t       [ NUM_STREAMS-1:0][        1:0]                   e_norm_2;
  comp_t       [ NUM_STREAMS-1:0][        1:0]                   e_norm_3;
  logic signed [ NUM_STREAMS-1:0][        1:0][WHITE_W+IQ_W-1:0] e_fold_prod;
  comp_t       [ NUM_STREAMS-1:0][        1:0]                   out_norm;
  comp_t       [ NUM_STREAMS-1:0][        1:0]                   out_fold;
  logic        [     NOISE_W-1:0]                                out_var;

  // INTERFACE
  assign head_valid         = ctrl.head_valid;
  assign head_pkt_id        = ctrl.head_desc.pkt_id;
  assign head_num_rx        = ctrl.head_desc.num_rx;
  assign head_num_streams   = ctrl.head_desc.num_streams;
  assign head_num_sc        = ctrl.head_desc.num_sc;
  assign start              = ctrl.start;
  assign abort              = ctrl.abort;
  assign ctrl.noise_ready   = noise_ready;
  assign ctrl.chan_done     = chan_done;
  assign ctrl.sc_issue      = sc_issue;
  assign ctrl.sc_issue_bank = sc_issue_bank;
  assign ctrl.frame_err     = frame_err;
  assign ctrl.frame_err_id  = frame_err_id;

  assign rows.valid         = row_valid;
  assign rows.row           = row_index;
  assign rows.last_row      = row_last;
  assign rows.tag           = row_tag;
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rows.h_norm[s] = {out_norm[s][1], out_norm[s][0]};
      rows.h_fold[s] = {out_fold[s][1], out_fold[s][0]};
    end
  end
  assign rows.noise_var     = out_var;

  // HANDSHAKE
  // tready looks only at registered state and the queue head, never at tvalid or abort.
  always_comb begin
    s_axis_chan_tready = 1'b0;
    if (rst_n) begin
      if (!pkt_active) begin
        s_axis_chan_tready = head_valid && !noise_pending;
      end else begin
        s_axis_chan_tready = pkt_discard || (row_count != '0) || !slot_busy[wr_slot];
      end
    end
  end

  assign beat_take   = s_axis_chan_tvalid && s_axis_chan_tready;
  assign noise_take  = beat_take && !pkt_active;
  assign row_take    = beat_take && pkt_active;
  assign row_keep    = row_take && !pkt_discard && !abort;
  assign row_is_last = (STREAM_CNT_W'(row_count) == pkt_num_rx - 1'b1);
  assign sc_is_last  = (SC_CNT_W'(sc_count) == pkt_num_sc - 1'b1);
  assign expect_last = pkt_active && row_is_last && sc_is_last;

  // NOISE BEAT
  always_comb begin
    for (int k = 0; k < NUM_RX; k++) noise_beat[k] = s_axis_chan_tdata[NOISE_W*k+:NOISE_W];
  end

  always_ff @(posedge clk) begin
    if (noise_take) begin
      next_pkt_id      <= head_pkt_id;
      next_num_rx      <= head_num_rx;
      next_num_streams <= head_num_streams;
      next_drsd        <= ctrl.head_desc.mode == MODE_DRSD;
      next_pair        <= ctrl.head_desc.pair;
      next_num_sc      <= head_num_sc;
    end
  end

  gmd_chan_whiten #(
      .NUM_RX(NUM_RX)
  ) u_whiten (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (noise_take),
      .noise    (noise_beat),
      .num_rx   (head_num_rx),
      .done     (whiten_done),
      .white    (next_white),
      .sigma_min(next_sigma_min),
      .variance (next_var)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_pending <= 1'b0;
      noise_ready   <= 1'b0;
    end else begin
      if (noise_take) noise_pending <= 1'b1;
      else if (start) noise_pending <= 1'b0;
      if (whiten_done) noise_ready <= 1'b1;
      else if (start) noise_ready <= 1'b0;
    end
  end

  // PACKET CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_active  <= 1'b0;
      pkt_discard <= 1'b0;
      pkt_bank    <= 1'b0;
      row_count   <= '0;
      sc_count    <= '0;
    end else begin
      if (abort) pkt_discard <= 1'b1;
      if (row_take) begin
        if (expect_last) pkt_active <= 1'b0;
        if (row_is_last) begin
          row_count <= '0;
          sc_count  <= sc_count + 1'b1;
        end else begin
          row_count <= row_count + 1'b1;
        end
      end
      if (start) begin
        pkt_active  <= 1'b1;
        pkt_discard <= 1'b0;
        pkt_bank    <= ctrl.start_bank;
        row_count   <= '0;
        sc_count    <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pkt_id          <= next_pkt_id;
      pkt_num_rx      <= next_num_rx;
      pkt_num_streams <= next_num_streams;
      pkt_drsd        <= next_drsd;
      pkt_pair        <= next_pair;
      pkt_num_sc      <= next_num_sc;
      pkt_ill_shift   <= ctrl.start_ill_shift;
      pkt_floor       <= ctrl.start_floor;
      pkt_sigma_min   <= next_sigma_min;
      pkt_white       <= next_white;
    end
  end

  // PROGRESS AND FRAMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_done <= 1'b0;
      frame_err <= 1'b0;
    end else begin
      chan_done <= row_take && expect_last;
      frame_err <= beat_take && (s_axis_chan_tlast != expect_last);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) frame_err_id <= pkt_active ? pkt_id : head_pkt_id;
  end

  // SLOT STATE
  always_comb begin
    for (int s = 0; s < 2; s++) slot_squash[s] = abort && slot_busy[s] && (slot_meta[s].bank == pkt_bank);
  end

  assign emit_go = slot_ready[rd_slot] && !slot_squash[rd_slot] && (gap == GAP_W'(SC_PERIOD - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slot_ready <= '0;
      wr_slot    <= 1'b0;
      rd_slot    <= 1'b0;
    end else begin
      if (row_keep && row_count == '0) slot_busy[wr_slot] <= 1'b1;
      if (row_keep && row_is_last) wr_slot <= !wr_slot;
      if (c3_valid && !slot_squash[c3_slot]) slot_ready[c3_slot] <= 1'b1;
      if (emit_go) begin
        slot_busy[rd_slot]  <= 1'b0;
        slot_ready[rd_slot] <= 1'b0;
        rd_slot             <= !rd_slot;
      end

      // Squashed slots are the newest ones, so the write pointer steps back to the oldest survivor.
      if (abort) begin
        for (int s = 0; s < 2; s++) begin
          if (slot_squash[s]) begin
            slot_busy[s]  <= 1'b0;
            slot_ready[s] <= 1'b0;
          end
        end
        wr_slot <= rd_slot ^ (slot_busy[rd_slot] && !slot_squash[rd_slot])
            ^ (slot_busy[!rd_slot] && !slot_squash[!rd_slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_keep && row_count == '0) begin
      slot_meta[wr_slot] <= '{
          bank: pkt_bank,
          sc: SC_W'(sc_count),
          last: sc_is_last,
          num_rx: pkt_num_rx,
          num_streams: pkt_num_streams,
          ill_shift: pkt_ill_shift,
          drsd: pkt_drsd,
          pair: pkt_pair,
          sigma_min: pkt_sigma_min,
          floor: pkt_floor
      };
    end
  end

  // WHITENING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= row_keep;
      b_valid <= a_valid && !abort;
    end
  end

  // The variances need no packet copy, because the next noise beat is taken only after the last
  // row beat of this packet.
  always_ff @(posedge clk) begin
    a_slot  <= wr_slot;
    a_row   <= row_count;
    a_last  <= row_is_last;
    a_white <= pkt_white[row_count];
    a_var   <= next_var[row_count];
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        a_h[s][c] <= (STREAM_CNT_W'(s) < pkt_num_streams) ? s_axis_chan_tdata[CPLX_W*s+IQ_W*c+:IQ_W] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    b_slot  <= a_slot;
    b_row   <= a_row;
    b_last  <= a_last;
    b_white <= a_white;
    b_var   <= a_var;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        b_v[s][c] <= V_W'($signed({1'b0, a_white}) * a_h[s][c]);
      end
    end
  end

  // EXPONENT
  // The OR of the magnitudes (negative values inverted) has a leading one where the widest value has its first significant bit.
  always_comb begin
    b_or = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        b_or = b_or | (b_v[s][c][V_W-2:0] ^ {(V_W - 1) {b_v[s][c][V_W-1]}});
      end
    end
  end

  assign b_or_slot = (b_row == '0) ? b_or : (slot_or[b_slot] | b_or);

  always_ff @(posedge clk) begin
    if (b_valid) slot_or[b_slot] <= b_or_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
    end else begin
      c1_valid <= b_valid && b_last && !abort;
      c2_valid <= c1_valid && !slot_squash[c1_slot];
      c3_valid <= c2_valid && !slot_squash[c2_slot];
    end
  end

  always_comb begin
    c1_exp = EXP_W'(15);
    for (int b = V_W - 17; b < V_W - 1; b++) begin
      if (c1_or[b]) c1_exp = EXP_W'(V_W - 2 - b);
    end
  end

  always_ff @(posedge clk) begin
    c1_slot       <= b_slot;
    c1_or         <= b_or_slot;
    c2_slot       <= c1_slot;
    c2_exp        <= c1_exp;
    c3_slot       <= c2_slot;
    c3_exp        <= c2_exp;
    c3_lambda_raw <= (64'(slot_meta[c2_slot].sigma_min) << {c2_exp, 1'b0}) >> 2;
  end

  // LAMBDA
  always_comb begin
    c3_lambda = (c3_lambda_raw < 64'(slot_meta[c3_slot].floor)) ? P_W'(slot_meta[c3_slot].floor) : P_W'(c3_lambda_raw);
    if (c3_lambda_raw > 64'(LAMBDA_MAX)) c3_lambda = LAMBDA_MAX;
  end

  always_ff @(posedge clk) begin
    if (c3_valid) begin
      slot_exp[c3_slot]    <= c3_exp;
      slot_lambda[c3_slot] <= c3_lambda;
    end
  end

  // ROW BUFFER
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) ram_v[s][c] = ram_rdata[V_W*(2*s+c)+:V_W];
    end
  end

  gmd_ram_1r1w #(
      .WIDTH(SLOT_ROW_W),
      .DEPTH(2 * NUM_RX)
  ) u_rows (
      .clk  (clk),
      .we   (b_valid),
      .waddr({b_slot, b_row}),
      .wdata({b_var, b_white, b_v}),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // EMISSION SEQUENCE
  assign ram_re    = emit_go || emit_active;
  assign ram_raddr = emit_go ? {rd_slot, ROW_W'(0)} : {emit_slot, emit_row};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_active <= 1'b0;
      emit_row    <= '0;
      gap         <= GAP_W'(SC_PERIOD - 1);
    end else begin
      if (emit_go) begin
        emit_active <= (NUM_RX > 1);
        emit_row    <= ROW_W'(1);
        gap         <= '0;
      end else begin
        if (emit_active) begin
          emit_row <= emit_row + 1'b1;
          if (emit_row == ROW_W'(NUM_RX - 1)) emit_active <= 1'b0;
        end
        if (gap != GAP_W'(SC_PERIOD - 1)) gap <= gap + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_go) begin
      emit_slot <= rd_slot;
      e_num_rx  <= slot_meta[rd_slot].num_rx;
    end
  end

  // OUTPUT PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid   <= '0;
      row_valid <= 1'b0;
      sc_issue  <= 1'b0;
    end else begin
      e_valid   <= {e_valid[2:0], ram_re};
      row_valid <= e_valid[3];
      sc_issue  <= e_valid[3] && (e_row[3] == '0);
    end
  end

  always_ff @(posedge clk) begin
    e_row[0]  <= emit_go ? '0 : emit_row;
    e_zero[0] <= !emit_go && (STREAM_CNT_W'(emit_row) >= e_num_rx);
    if (emit_go) begin
      e_tag[0] <= '{
          bank: slot_meta[rd_slot].bank,
          sc: slot_meta[rd_slot].sc,
          last: slot_meta[rd_slot].last,
          e: slot_exp[rd_slot],
          lambda: slot_lambda[rd_slot],
          num_streams: slot_meta[rd_slot].num_streams,
          ill_shift: slot_meta[rd_slot].ill_shift,
          drsd: slot_meta[rd_slot].drsd,
          pair: slot_meta[rd_slot].pair
      };
    end
    for (int i = 1; i < 4; i++) begin
      e_row[i]  <= e_row[i-1];
      e_zero[i] <= e_zero[i-1];
      e_tag[i]  <= e_tag[i-1];
    end
  end

  // Shift by the block exponent
  always_ff @(posedge clk) begin
    e_white_1 <= ram_rdata[SLOT_ROW_W-NOISE_W-1-:WHITE_W];
    e_var[1]  <= ram_rdata[SLOT_ROW_W-1-:NOISE_W];
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) e_shifted[s][c] <= ram_v[s][c] <<< e_tag[0].e;
    end
  end

  // Round to Q1.15
  always_ff @(posedge clk) begin
    e_white_2 <= e_zero[1] ? '0 : e_white_1;
    e_var[2]  <= e_zero[1] ? '0 : e_var[1];
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        if (e_zero[1]) begin
          e_norm_2[s][c] <= '0;
        end else if (e_shifted[s][c] >= white_comp_t'(32'h7fff_8000)) begin
          e_norm_2[s][c] <= comp_t'(16'h7fff);
        end else begin
          e_norm_2[s][c] <= comp_t'((e_shifted[s][c] + white_comp_t'(32'h8000)) >>> 16);
        end
      end
    end
  end

  // Fold in the whitening factor again
  always_ff @(posedge clk) begin
    e_norm_3 <= e_norm_2;
    e_var[3] <= e_var[2];
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        e_fold_prod[s][c] <= $signed({1'b0, e_white_2}) * e_norm_2[s][c];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_norm      <= e_norm_3;
    out_var       <= e_var[3];
    row_index     <= e_row[3];
    row_last      <= (e_row[3] == ROW_W'(NUM_RX - 1));
    row_tag       <= e_tag[3];
    sc_issue_bank <= e_tag[3].bank;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < 2; c++) begin
        out_fold[s][c] <= comp_t'((e_fold_prod[s][c] + 33'sh8000) >>> 16);
      end
    end
  end

endmodule
