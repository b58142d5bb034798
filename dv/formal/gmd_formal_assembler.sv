// Assembler proof harness: record order, count and progress through the output buffer.
module gmd_formal_assembler
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PROGRESS_BOUND = 12
) (
    input logic clk,
    input logic rst_n,

    // RECORD SOURCE
    input logic                 start,  // half 0 of a record, half 1 follows in the next cycle
    input path_e                port,
    input logic [REC_LLR_W-1:0] rec_llrs,
    input logic                 mark,  // this record is the tracked one
    input logic [ PKT_ID_W-1:0] mark_pkt_id,
    input logic [    SYM_W-1:0] mark_sym,
    input logic [     SC_W-1:0] mark_sc,
    input logic                 mark_first,
    input logic                 mark_last,
    input logic                 m_axis_llr_tready
);

  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned AGE_W = 6;

  gmd_llr_if #(.LANES(LANES)) demap_llr ();
  gmd_llr_if #(.LANES(LANES)) drsd_llr ();
  gmd_llr_if #(.LANES(LANES)) erase_llr ();
  gmd_credit_if credit ();
  gmd_cmpl_if cmpl ();

  logic [LLR_BEAT_W-1:0] llr_tdata;
  logic [ LLR_LANES-1:0] llr_tkeep;
  logic [   TUSER_W-1:0] llr_tuser;
  logic                  llr_tvalid;
  logic                  llr_tlast;

  // SOURCE
  // Every record but the tracked one carries a zero tag. The assembler only moves the tag,
  // so a lost, repeated or reordered record shows up against the one tracked record.
  logic     second;
  path_e    second_port;
  vec_tag_t second_tag;
  vec_tag_t tag;
  logic     any_marked;

  always_comb begin
    tag = '0;
    tag.rec_llrs = rec_llrs;
    if (mark) begin
      tag.pkt_id = mark_pkt_id;
      tag.sym = mark_sym;
      tag.sc = mark_sc;
      tag.first = mark_first;
      tag.last = mark_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else begin
      second <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      second_port <= port;
      second_tag  <= tag;
    end
  end

  for (genvar p = 0; p < 3; p++) begin : g_port
    gmd_llr_if #(.LANES(LANES)) source ();

    assign source.valid = (start && port == path_e'(p)) || (second && second_port == path_e'(p));
    assign source.half = second;
    assign source.llr = '0;
    assign source.ill = 1'b0;
    assign source.tag = second ? second_tag : tag;
  end

  assign demap_llr.valid = g_port[PATH_MMSE].source.valid;
  assign demap_llr.half = g_port[PATH_MMSE].source.half;
  assign demap_llr.llr = '0;
  assign demap_llr.ill = 1'b0;
  assign demap_llr.tag = g_port[PATH_MMSE].source.tag;
  assign drsd_llr.valid = g_port[PATH_DRSD].source.valid;
  assign drsd_llr.half = g_port[PATH_DRSD].source.half;
  assign drsd_llr.llr = '0;
  assign drsd_llr.ill = 1'b0;
  assign drsd_llr.tag = g_port[PATH_DRSD].source.tag;
  assign erase_llr.valid = g_port[PATH_ERASE].source.valid;
  assign erase_llr.half = g_port[PATH_ERASE].source.half;
  assign erase_llr.llr = '0;
  assign erase_llr.ill = 1'b0;
  assign erase_llr.tag = g_port[PATH_ERASE].source.tag;

  // DESIGN UNDER PROOF
  gmd_llr_assembler #(
      .NUM_STREAMS(NUM_STREAMS),
      .DEPTH(DEPTH)
  ) u_llr_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .demap(demap_llr),
      .drsd(drsd_llr),
      .erase(erase_llr),
      .credit(credit),
      .cmpl(cmpl),
      .m_axis_llr_tdata(llr_tdata),
      .m_axis_llr_tkeep(llr_tkeep),
      .m_axis_llr_tuser(llr_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast(llr_tlast)
  );

  // RECORD KEYS
  typedef struct packed {
    logic                last;
    logic                first;
    logic [SC_W-1:0]     sc;
    logic [SYM_W-1:0]    sym;
    logic [PKT_ID_W-1:0] pkt_id;
  } key_t;

  function automatic key_t tag_key(input vec_tag_t t);
    return '{last: t.last, first: t.first, sc: t.sc, sym: t.sym, pkt_id: t.pkt_id};
  endfunction

  function automatic key_t user_key(input llr_user_t u);
    return '{last: u.last, first: u.first, sc: u.sc, sym: u.sym, pkt_id: u.pkt_id};
  endfunction

  // COUNTS
  logic               rec_out;
  llr_user_t          user;
  logic [COUNT_W-1:0] beats;  // credits in use, as the sequencer counts them
  logic [COUNT_W-1:0] in_flight;  // records started and not yet out
  logic [COUNT_W-1:0] not_done;  // records started and not yet reported by rec_done

  assign rec_out = llr_tvalid && m_axis_llr_tready && llr_tlast;
  assign user = llr_user_t'(llr_tuser);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats <= '0;
      in_flight <= '0;
      not_done <= '0;
    end else begin
      beats <= beats + COUNT_W'(start) - COUNT_W'(credit.beat_return);
      in_flight <= in_flight + COUNT_W'(start) - COUNT_W'(rec_out);
      not_done <= not_done + COUNT_W'(start) - COUNT_W'(credit.rec_done);
    end
  end

  // TRACKED RECORD
  logic                     track_out_pending;
  logic                     track_done_pending;
  logic [COUNT_W-1:0]       out_ahead;
  logic [COUNT_W-1:0]       done_ahead;
  logic [COUNT_W-1:0]       ahead_at_mark;
  vec_tag_t                 track_tag;
  path_e                    track_port;
  logic [AGE_W-1:0]         track_age;
  logic                     track_ready;
  logic                     user_zero;
  logic                     user_tracked;

  assign any_marked = track_out_pending || track_done_pending;
  assign user_zero = user.pkt_id == '0 && user.sym == '0 && user.sc == '0 && !user.first &&
      !user.last;
  assign user_tracked = user.pkt_id == track_tag.pkt_id && user.sym == track_tag.sym &&
      user.sc == track_tag.sc && user.first == track_tag.first && user.last == track_tag.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_out_pending <= 1'b0;
      track_done_pending <= 1'b0;
    end else if (start && mark) begin
      track_out_pending <= 1'b1;
      track_done_pending <= 1'b1;
      out_ahead <= in_flight - COUNT_W'(rec_out);
      ahead_at_mark <= in_flight - COUNT_W'(rec_out);
      done_ahead <= not_done - COUNT_W'(credit.rec_done);
      track_tag <= tag;
      track_port <= port;
      track_age <= '0;
      track_ready <= 1'b1;
    end else begin
      if (track_age != '1) track_age <= track_age + 1'b1;
      if (!m_axis_llr_tready) track_ready <= 1'b0;
      if (track_out_pending && rec_out) begin
        if (out_ahead == '0) track_out_pending <= 1'b0;
        else out_ahead <= out_ahead - 1'b1;
      end
      if (track_done_pending && credit.rec_done) begin
        if (done_ahead == '0) track_done_pending <= 1'b0;
        else done_ahead <= done_ahead - 1'b1;
      end
    end
  end

  // ASSUMPTIONS
  // The sequencer's credits bound the beats in flight, one per record at 2 streams, and a
  // record starts at most every 2 cycles. Only one record is tracked at a time.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
    assume (!start || (!second && beats < COUNT_W'(DEPTH) && port != 2'd3 &&
                       rec_llrs <= REC_LLR_W'(2 * MAX_SYM_BITS)));
    assume (!(start && mark && any_marked));
    assume (!(start && mark) || tag_key(tag) != '0);
  end

  // PROPERTIES
  record_has_input :
  assert property (@(posedge clk) !rec_out || in_flight != '0);

  tracked_record_in_place :
  assert property (@(posedge clk) !(rec_out && track_out_pending && out_ahead == '0) ||
                   user_tracked);

  other_records_untagged :
  assert property (@(posedge clk) !(llr_tvalid && rst_n) ||
                   (track_out_pending && out_ahead == '0) || user_zero);

  done_has_input :
  assert property (@(posedge clk) !rst_n || !credit.rec_done || not_done != '0);

  tracked_done_in_place :
  assert property (@(posedge clk) !(rst_n && credit.rec_done && track_done_pending &&
                                    done_ahead == '0) ||
                   (credit.rec_path == track_port && cmpl.rec_id == track_tag.pkt_id &&
                    cmpl.rec_last == track_tag.last &&
                    cmpl.rec_erasure == (track_port == PATH_ERASE)));

  done_before_out :
  assert property (@(posedge clk) !rst_n || not_done <= in_flight);

  tracked_record_in_time :
  assert property (@(posedge clk) !rst_n || !(track_out_pending && track_ready &&
                                              track_age >= AGE_W'(PROGRESS_BOUND)));

  buffer_in_range :
  assert property (@(posedge clk) !rst_n || beats <= COUNT_W'(DEPTH));


  // REACHED EVENTS
  // Repasses and drains reach the assembler as ordinary records of their own packet IDs, so
  // the cover only needs a drain's last erasure record followed by a DRSD record.
  logic drsd_behind_track;

  always_ff @(posedge clk) begin
    if (!rst_n || (start && mark)) drsd_behind_track <= 1'b0;
    else if (start && any_marked && port == PATH_DRSD) drsd_behind_track <= 1'b1;
  end

  drain_end_then_drsd :
  cover property (@(posedge clk) rst_n && rec_out && track_out_pending && out_ahead == '0 &&
                  track_port == PATH_ERASE && track_tag.last && drsd_behind_track);

  tracked_behind_three :
  cover property (@(posedge clk) rst_n && rec_out && track_out_pending && out_ahead == '0 &&
                  ahead_at_mark == COUNT_W'(DEPTH - 1));

  tracked_erasure_done :
  cover property (@(posedge clk) rst_n && credit.rec_done && track_done_pending &&
                  done_ahead == '0 && track_port == PATH_ERASE);

  buffer_full_stalled :
  cover property (@(posedge clk) rst_n && in_flight == COUNT_W'(DEPTH) && !m_axis_llr_tready);

  // INDUCTION HELPERS
  // Every place that can hold a record is listed with the number of records ahead of it,
  // so that the tracked record's place and count of records ahead are tied together.
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned USER_LSB = LLR_LANES + LLR_BEAT_W;
  localparam int unsigned PLACES = 8 + DEPTH;
  localparam int unsigned DONE_PLACES = 4;

  logic [PLACES-1:0]              place_valid;
  key_t [PLACES-1:0]              place_key;
  logic [PLACES-1:0][COUNT_W-1:0] place_ahead;
  logic [PLACES-1:0]              place_match;
  logic [PLACES-1:0]              place_clean;
  logic [COUNT_W-1:0]             held;
  logic [COUNT_W-1:0]             s1_rec;
  logic [COUNT_W-1:0]             s2_rec;
  logic [COUNT_W-1:0]             rec_rec;
  logic [COUNT_W-1:0]             out_rec;
  logic [COUNT_W-1:0]             skid_rec;
  logic [COUNT_W-1:0]             rd_rec;
  logic [PTR_W:0]                 buffered;
  logic [LLR_BEAT_W+LLR_LANES+TUSER_W:0] buffer_word[DEPTH];
  logic [LLR_BEAT_W+LLR_LANES+TUSER_W:0] skid_word[2];
  key_t                           track_key;
  path_e                          s1_path;
  path_e                          s2_path;
  path_e                          rec_path;

  assign track_key = tag_key(track_tag);
  assign s1_rec = COUNT_W'(u_llr_assembler.s1_valid && u_llr_assembler.s1_half);
  assign s2_rec = COUNT_W'(u_llr_assembler.s2_valid && u_llr_assembler.s2_half);
  assign rec_rec = COUNT_W'(u_llr_assembler.rec_valid);
  assign out_rec = COUNT_W'(u_llr_assembler.out_valid);
  assign skid_rec = COUNT_W'(u_llr_assembler.skid_count);
  assign rd_rec = COUNT_W'(u_llr_assembler.rd_pending);
  assign buffered = u_llr_assembler.wr_ptr - u_llr_assembler.rd_ptr;
  assign s1_path = u_llr_assembler.s1_path;
  assign s2_path = u_llr_assembler.s2_path;
  assign rec_path = u_llr_assembler.rec_path;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) buffer_word[j] = u_llr_assembler.u_buffer.g_flops.mem[j];
    skid_word[0] = u_llr_assembler.skid[0];
    skid_word[1] = u_llr_assembler.skid[1];
  end

  always_comb begin
    // output register, skid, read in flight
    place_valid[0] = u_llr_assembler.out_valid;
    place_key[0] = user_key(u_llr_assembler.out_entry.user);
    place_ahead[0] = '0;
    place_valid[1] = u_llr_assembler.skid_count >= 2'd1;
    place_key[1] = user_key(llr_user_t'(skid_word[0][USER_LSB+:TUSER_W]));
    place_ahead[1] = out_rec;
    place_valid[2] = u_llr_assembler.skid_count == 2'd2;
    place_key[2] = user_key(llr_user_t'(skid_word[1][USER_LSB+:TUSER_W]));
    place_ahead[2] = out_rec + 1'b1;
    place_valid[3] = u_llr_assembler.rd_pending;
    place_key[3] = user_key(llr_user_t'(u_llr_assembler.rd_data[USER_LSB+:TUSER_W]));
    place_ahead[3] = out_rec + skid_rec;

    // buffer
    for (int j = 0; j < DEPTH; j++) begin
      logic [PTR_W-1:0] offset;
      offset = PTR_W'(j) - u_llr_assembler.rd_ptr[PTR_W-1:0];
      place_valid[4+j] = (PTR_W + 1)'(offset) < buffered;
      place_key[4+j] = user_key(llr_user_t'(buffer_word[j][USER_LSB+:TUSER_W]));
      place_ahead[4+j] = out_rec + skid_rec + rd_rec + COUNT_W'(offset);
    end

    // record, placement and input stages, and half 1 at the input
    place_valid[4+DEPTH] = u_llr_assembler.rec_valid;
    place_key[4+DEPTH] = '{last: u_llr_assembler.rec_info.last, first: u_llr_assembler.rec_info.first,
                           sc: u_llr_assembler.rec_info.sc, sym: u_llr_assembler.rec_info.sym,
                           pkt_id: u_llr_assembler.rec_info.pkt_id};
    place_ahead[4+DEPTH] = out_rec + skid_rec + rd_rec + COUNT_W'(buffered);
    place_valid[5+DEPTH] = u_llr_assembler.s2_valid && u_llr_assembler.s2_half;
    place_key[5+DEPTH] = '{last: u_llr_assembler.s2_info.last, first: u_llr_assembler.s2_info.first,
                           sc: u_llr_assembler.s2_info.sc, sym: u_llr_assembler.s2_info.sym,
                           pkt_id: u_llr_assembler.s2_info.pkt_id};
    place_ahead[5+DEPTH] = place_ahead[4+DEPTH] + rec_rec;
    place_valid[6+DEPTH] = u_llr_assembler.s1_valid && u_llr_assembler.s1_half;
    place_key[6+DEPTH] = '{last: u_llr_assembler.s1_info.last, first: u_llr_assembler.s1_info.first,
                           sc: u_llr_assembler.s1_info.sc, sym: u_llr_assembler.s1_info.sym,
                           pkt_id: u_llr_assembler.s1_info.pkt_id};
    place_ahead[6+DEPTH] = place_ahead[5+DEPTH] + s2_rec;
    place_valid[7+DEPTH] = second;
    place_key[7+DEPTH] = tag_key(second_tag);
    place_ahead[7+DEPTH] = place_ahead[6+DEPTH] + s1_rec;

    held = place_ahead[7+DEPTH] + COUNT_W'(second);
    for (int i = 0; i < PLACES; i++) begin
      place_match[i] = place_valid[i] && track_out_pending && place_key[i] == track_key &&
          place_ahead[i] == out_ahead;
      place_clean[i] = !place_valid[i] || place_key[i] == '0 || place_match[i];
    end
  end

  helper_held :
  assert property (@(posedge clk) !rst_n || (in_flight == held && beats == in_flight +
                   COUNT_W'(credit.beat_return) && not_done == COUNT_W'(second) + s1_rec + s2_rec +
                   rec_rec && in_flight <= COUNT_W'(DEPTH) && u_llr_assembler.skid_count != 2'd3 &&
                   out_rec + skid_rec + rd_rec <= COUNT_W'(3)));

  helper_halves :
  assert property (@(posedge clk) !rst_n || (second == (u_llr_assembler.s1_valid &&
                   !u_llr_assembler.s1_half) && (u_llr_assembler.s2_valid && !u_llr_assembler.s2_half)
                   == (u_llr_assembler.s1_valid && u_llr_assembler.s1_half) &&
                   (!u_llr_assembler.rec_valid || !u_llr_assembler.rec_two) &&
                   (!u_llr_assembler.s1_valid || u_llr_assembler.s1_info.rec_llrs <=
                    REC_LLR_W'(2 * MAX_SYM_BITS)) &&
                   (!u_llr_assembler.s2_valid || u_llr_assembler.s2_info.rec_llrs <=
                    REC_LLR_W'(2 * MAX_SYM_BITS)) &&
                   (!second || second_tag.rec_llrs <= REC_LLR_W'(2 * MAX_SYM_BITS))));

  helper_single_beats :
  assert property (@(posedge clk) !rst_n || ((!u_llr_assembler.out_valid ||
                   u_llr_assembler.out_entry.last) && (u_llr_assembler.skid_count == 2'd0 ||
                   skid_word[0][LLR_BEAT_W+LLR_LANES+TUSER_W]) &&
                   (u_llr_assembler.skid_count != 2'd2 || skid_word[1][LLR_BEAT_W+LLR_LANES+TUSER_W])
                   && (!u_llr_assembler.rd_pending ||
                   u_llr_assembler.rd_data[LLR_BEAT_W+LLR_LANES+TUSER_W])));

  for (genvar j = 0; j < DEPTH; j++) begin : g_buffer
    helper_buffer_last :
    assert property (@(posedge clk) !rst_n || !place_valid[4+j] ||
                     buffer_word[j][LLR_BEAT_W+LLR_LANES+TUSER_W]);
  end

  helper_places :
  assert property (@(posedge clk) !rst_n || (&place_clean && (!track_out_pending ||
                   |place_match) && (!any_marked || track_key != '0)));

  helper_done :
  assert property (@(posedge clk) !rst_n || (track_done_pending ==
                   (place_match[7+DEPTH] || place_match[6+DEPTH] || place_match[5+DEPTH] ||
                    place_match[4+DEPTH]) && (!track_done_pending ||
                   done_ahead == out_ahead - place_ahead[4+DEPTH])));

  helper_paths :
  assert property (@(posedge clk) !rst_n || ((!place_match[7+DEPTH] || second_port == track_port)
                   && (!place_match[6+DEPTH] || s1_path == track_port) &&
                   (!place_match[5+DEPTH] || s2_path == track_port) &&
                   (!place_match[4+DEPTH] || rec_path == track_port) &&
                   (!u_llr_assembler.s1_valid || s1_path != 2'd3) &&
                   (!u_llr_assembler.s2_valid || s2_path != 2'd3) &&
                   (!u_llr_assembler.rec_valid || rec_path != 2'd3) &&
                   (!second || second_port != 2'd3)));

endmodule
