// LLR record packing, output buffer and credit returns.
module gmd_llr_assembler
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned DEPTH = 128
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           gmd_llr_if.dst                        demap,
           gmd_llr_if.dst                        drsd,
           gmd_llr_if.dst                        erase,
           gmd_credit_if.buffer                  credit,
           gmd_cmpl_if.src                       cmpl,
    output logic                [LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output logic                [ LLR_LANES-1:0] m_axis_llr_tkeep,
    output logic                [   TUSER_W-1:0] m_axis_llr_tuser,
    output logic                                 m_axis_llr_tvalid,
    input  logic                                 m_axis_llr_tready,
    output logic                                 m_axis_llr_tlast
);

  localparam int unsigned HALF = NUM_STREAMS / 2;
  localparam int unsigned REC_LANES =
      (NUM_STREAMS * MAX_SYM_BITS > LLR_LANES) ? 2 * LLR_LANES : LLR_LANES;
  localparam int unsigned OFFSET_W = 6;  // offsets in pairs of lanes, up to 35
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = 1 + TUSER_W + LLR_LANES + LLR_BEAT_W;
  localparam int unsigned SKID = 2;

  typedef logic [HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] half_llr_t;
  typedef logic [REC_LANES-1:0][LLR_W-1:0] record_t;

  typedef struct packed {
    logic [PKT_ID_W-1:0]  pkt_id;
    logic [SYM_W-1:0]     sym;
    logic [SC_W-1:0]      sc;
    logic                 first;
    logic                 last;
    logic [REC_LLR_W-1:0] rec_llrs;
  } rec_info_t;

  typedef struct packed {
    logic                  last;
    llr_user_t             user;
    logic [LLR_LANES-1:0]  keep;
    logic [LLR_BEAT_W-1:0] data;
  } entry_t;

  // INPUT STAGE
  logic                                       s1_valid;
  logic                                       s1_half;
  path_e                                      s1_path;
  logic                                       s1_ill;
  half_llr_t                                  s1_llr;
  rec_info_t                                  s1_info;
  logic      [STREAM_CNT_W-1:0]               s1_streams;
  logic      [ MAX_STREAMS-1:0][   QAM_W-1:0] s1_qam;
  logic      [ MAX_STREAMS-1:0][         2:0] axis_bits;
  logic      [ MAX_STREAMS-1:0][OFFSET_W-1:0] prefix         [   4];
  logic      [        HALF-1:0][OFFSET_W-1:0] half_offset;
  half_llr_t                                  masked_llr;

  // PLACEMENT STAGE
  logic                                       s2_valid;
  logic                                       s2_half;
  path_e                                      s2_path;
  logic                                       s2_ill;
  half_llr_t                                  s2_llr;
  logic      [        HALF-1:0][OFFSET_W-1:0] s2_offset;
  rec_info_t                                  s2_info;
  record_t                                    placed;
  record_t                                    half0_lanes;
  logic                                       half0_ill;

  // RECORD STAGE
  logic                                       rec_valid;
  logic                                       rec_beat;
  logic                                       rec_two;
  path_e                                      rec_path;
  logic                                       rec_erasure;
  logic                                       rec_ill;
  record_t                                    rec_lanes;
  rec_info_t                                  rec_info;
  logic                                       rec_end;
  logic      [   REC_LLR_W-1:0]               rec_keep_lanes;
  entry_t                                     wr_entry;

  // BUFFER
  logic      [         PTR_W:0]               wr_ptr;
  logic      [         PTR_W:0]               rd_ptr;
  logic                                       rd_issue;
  logic                                       rd_pending;
  logic      [     ENTRY_W-1:0]               rd_data;
  entry_t                                     rd_entry;

  // OUTPUT REGISTERS
  logic                                       out_valid;
  entry_t                                     out_entry;
  entry_t                                     skid           [SKID];
  logic      [             1:0]               skid_count;
  logic                                       pop;
  logic                                       out_free;
  logic                                       skid_pop;
  logic                                       arrive_out;
  logic                                       arrive_skid;

  // The scale, the counter-hypothesis bit and the DRSD form are spent upstream, and the erasure
  // flag follows from the port.
  // verilator lint_off UNUSEDSIGNAL
  logic                                       unused_tag;
  assign unused_tag = ^{demap.tag.llr_scale, demap.tag.erasure, demap.tag.counter_hyp,
                        demap.tag.pair, drsd.tag.llr_scale, drsd.tag.erasure, drsd.tag.counter_hyp,
                        drsd.tag.pair, erase.tag.llr_scale, erase.tag.erasure, erase.tag.counter_hyp,
                        erase.tag.pair};
  // verilator lint_on UNUSEDSIGNAL

  // INPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= demap.valid || drsd.valid || erase.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (demap.valid) begin
      s1_half <= demap.half;
      s1_path <= PATH_MMSE;
      s1_ill <= demap.ill;
      s1_llr <= demap.llr;
      s1_info.pkt_id <= demap.tag.pkt_id;
      s1_info.sym <= demap.tag.sym;
      s1_info.sc <= demap.tag.sc;
      s1_info.first <= demap.tag.first;
      s1_info.last <= demap.tag.last;
      s1_info.rec_llrs <= demap.tag.rec_llrs;
      s1_streams <= demap.tag.num_streams;
      s1_qam <= demap.tag.qam;
    end else if (drsd.valid) begin
      s1_half <= drsd.half;
      s1_path <= PATH_DRSD;
      s1_ill <= drsd.ill;
      s1_llr <= drsd.llr;
      s1_info.pkt_id <= drsd.tag.pkt_id;
      s1_info.sym <= drsd.tag.sym;
      s1_info.sc <= drsd.tag.sc;
      s1_info.first <= drsd.tag.first;
      s1_info.last <= drsd.tag.last;
      s1_info.rec_llrs <= drsd.tag.rec_llrs;
      s1_streams <= drsd.tag.num_streams;
      s1_qam <= drsd.tag.qam;
    end else if (erase.valid) begin
      s1_half <= erase.half;
      s1_path <= PATH_ERASE;
      s1_ill <= erase.ill;
      s1_llr <= erase.llr;
      s1_info.pkt_id <= erase.tag.pkt_id;
      s1_info.sym <= erase.tag.sym;
      s1_info.sc <= erase.tag.sc;
      s1_info.first <= erase.tag.first;
      s1_info.last <= erase.tag.last;
      s1_info.rec_llrs <= erase.tag.rec_llrs;
      s1_streams <= erase.tag.num_streams;
      s1_qam <= erase.tag.qam;
    end
  end

  // STREAM OFFSETS
  // Offsets count pairs of lanes. The prefix sum is a three-level parallel prefix to fit the cycle.
  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      axis_bits[s] = (s < s1_streams) ? qam_axis_bits(s1_qam[s]) : 3'd0;
      prefix[0][s] = OFFSET_W'(axis_bits[s]);
    end
    for (int level = 0; level < 3; level++) begin
      for (int s = 0; s < MAX_STREAMS; s++) begin
        prefix[level+1][s] = prefix[level][s] +
            ((s >= (1 << level)) ? prefix[level][s-(1<<level)] : OFFSET_W'(0));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      int stream;
      stream = s1_half ? HALF + i : i;
      half_offset[i] = prefix[3][stream] - OFFSET_W'(axis_bits[stream]);
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        masked_llr[i][j] = (j < 2 * axis_bits[stream]) ? s1_llr[i][j] : '0;
      end
    end
  end

  // PLACEMENT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_half <= s1_half;
      s2_path <= s1_path;
      s2_ill <= s1_ill;
      s2_llr <= masked_llr;
      s2_offset <= half_offset;
      s2_info <= s1_info;
    end
  end

  // PLACEMENT
  always_comb begin
    placed = '0;
    for (int i = 0; i < HALF; i++) begin
      placed |= (REC_LANES * LLR_W)'(s2_llr[i]) << (2 * LLR_W * s2_offset[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && !s2_half) begin
      half0_lanes <= placed;
      half0_ill   <= s2_ill;
    end
  end

  // RECORD REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (s2_valid && s2_half) begin
      rec_valid <= 1'b1;
    end else if (rec_end) begin
      rec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_half) begin
      rec_beat <= 1'b0;
      rec_two <= s2_info.rec_llrs > REC_LLR_W'(LLR_LANES);
      rec_path <= s2_path;
      rec_erasure <= s2_path == PATH_ERASE;
      rec_ill <= s2_ill || half0_ill;
      rec_lanes <= half0_lanes | placed;
      rec_info <= s2_info;
    end else if (rec_valid) begin
      rec_beat <= 1'b1;
    end
  end

  // BUFFER WRITE
  assign rec_end = rec_valid && (!rec_two || rec_beat);
  assign rec_keep_lanes = rec_two && rec_beat ? rec_info.rec_llrs - REC_LLR_W'(LLR_LANES) :
      rec_two ? REC_LLR_W'(LLR_LANES) : rec_info.rec_llrs;

  always_comb begin
    wr_entry.last = rec_end;
    wr_entry.user.last = rec_info.last;
    wr_entry.user.first = rec_info.first;
    wr_entry.user.erasure = rec_erasure;
    wr_entry.user.ill = rec_ill;
    wr_entry.user.sc = rec_info.sc;
    wr_entry.user.sym = rec_info.sym;
    wr_entry.user.pkt_id = rec_info.pkt_id;
    wr_entry.keep = ~({LLR_LANES{1'b1}} << rec_keep_lanes);
    wr_entry.data = rec_beat ? rec_lanes[REC_LANES-1-:LLR_LANES] : rec_lanes[LLR_LANES-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (rec_valid) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  gmd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk  (clk),
      .we   (rec_valid),
      .waddr(wr_ptr[PTR_W-1:0]),
      .wdata(wr_entry),
      .re   (rd_issue),
      .raddr(rd_ptr[PTR_W-1:0]),
      .rdata(rd_data)
  );

  // RECORD EVENTS
  assign credit.rec_done = rec_end;
  assign credit.rec_path = rec_path;
  assign cmpl.rec = rec_end;
  assign cmpl.rec_id = rec_info.pkt_id;
  assign cmpl.rec_erasure = rec_erasure;
  assign cmpl.rec_last = rec_info.last;

  // BUFFER READ
  // A read is issued only while the output register, the skid and the read in flight hold
  // fewer than three beats, so no tready term reaches the RAM enable.
  assign rd_issue = (wr_ptr != rd_ptr) && (3'(out_valid) + 3'(skid_count) + 3'(rd_pending) < 3'd3);
  assign rd_entry = entry_t'(rd_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      rd_pending <= 1'b0;
    end else begin
      if (rd_issue) rd_ptr <= rd_ptr + 1'b1;
      rd_pending <= rd_issue;
    end
  end

  // OUTPUT REGISTER AND SKID
  assign pop = out_valid && m_axis_llr_tready;
  assign out_free = !out_valid || pop;
  assign skid_pop = out_free && skid_count != '0;
  assign arrive_out = out_free && skid_count == '0 && rd_pending;
  assign arrive_skid = rd_pending && !arrive_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_count <= '0;
    end else begin
      if (out_free) out_valid <= skid_pop || arrive_out;
      skid_count <= skid_count - 2'(skid_pop) + 2'(arrive_skid);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      out_entry <= skid[0];
    end else if (arrive_out) begin
      out_entry <= rd_entry;
    end

    if (skid_pop && skid_count == 2'd2) skid[0] <= skid[1];
    if (arrive_skid) begin
      if (skid_count - 2'(skid_pop) == 2'd0) begin
        skid[0] <= rd_entry;
      end else begin
        skid[1] <= rd_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit.beat_return <= 1'b0;
    end else begin
      credit.beat_return <= pop;
    end
  end

  assign m_axis_llr_tvalid = out_valid && rst_n;
  assign m_axis_llr_tdata  = out_entry.data;
  assign m_axis_llr_tkeep  = out_entry.keep;
  assign m_axis_llr_tuser  = out_entry.user;
  assign m_axis_llr_tlast  = out_entry.last;

endmodule
