// Input order, buffer bounds and output handshake of gmd_llr_assembler, bound to every instance.
module gmd_llr_assembler_chk
  import gmd_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned PTR_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  demap_valid,
    input logic                  demap_half,
    input logic                  drsd_valid,
    input logic                  drsd_half,
    input logic                  erase_valid,
    input logic                  erase_half,
    input vec_tag_t              demap_tag,
    input vec_tag_t              drsd_tag,
    input vec_tag_t              erase_tag,
    input logic                  buffer_write,
    input logic                  rec_done,
    input logic [           1:0] rec_path,
    input logic                  rec_erasure,
    input logic [       PTR_W:0] wr_ptr,
    input logic [       PTR_W:0] rd_ptr,
    input logic [LLR_BEAT_W-1:0] tdata,
    input logic [ LLR_LANES-1:0] tkeep,
    input logic [   TUSER_W-1:0] tuser,
    input logic                  tvalid,
    input logic                  tready,
    input logic                  tlast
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

  logic                       in_valid;
  logic                       in_half;
  logic      [           1:0] in_port;
  logic      [           1:0] open_port;  // port of the pending half 0
  logic                       half0_open;  // half 0 seen, half 1 pending
  logic                       in_record;  // first beat of a record taken, more to come
  logic                       have_prev;
  llr_user_t                  user;
  logic      [  PKT_ID_W-1:0] prev_pkt_id;
  logic      [     SYM_W-1:0] prev_sym;
  logic      [      SC_W-1:0] prev_sc;
  logic      [LLR_BEAT_W-1:0] keep_bits;

  // Records that have entered, in input order, until their last beat leaves
  localparam int unsigned REC_QUEUE = 2 * DEPTH + 8;
  localparam int unsigned REC_QUEUE_W = $clog2(REC_QUEUE);

  typedef struct packed {
    logic [PKT_ID_W-1:0] pkt_id;
    logic [SYM_W-1:0]    sym;
    logic [SC_W-1:0]     sc;
    logic                first;
    logic                last;
  } rec_pos_t;

  vec_tag_t                     in_tag;
  rec_pos_t                     rec_queue  [REC_QUEUE];
  logic     [REC_QUEUE_W-1:0]   rec_head;
  logic     [REC_QUEUE_W-1:0]   rec_tail;
  logic     [  REC_QUEUE_W:0]   rec_held;
  logic                         rec_in;
  logic                         rec_leaves;

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      keep_bits[lane*LLR_W+:LLR_W] = {LLR_W{tkeep[lane]}};
    end
  end

  assign in_valid = demap_valid || drsd_valid || erase_valid;
  assign in_half = demap_valid ? demap_half : drsd_valid ? drsd_half : erase_half;
  assign in_port = demap_valid ? 2'd0 : drsd_valid ? 2'd1 : 2'd2;
  assign user = llr_user_t'(tuser);
  assign in_tag = demap_valid ? demap_tag : drsd_valid ? drsd_tag : erase_tag;
  assign rec_in = in_valid && in_half;
  assign rec_leaves = tvalid && tready && tlast;

  // RECORD QUEUE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_head <= '0;
      rec_tail <= '0;
      rec_held <= '0;
    end else begin
      if (rec_in) begin
        rec_queue[rec_tail] <= '{pkt_id: in_tag.pkt_id, sym: in_tag.sym, sc: in_tag.sc,
                                 first: in_tag.first, last: in_tag.last};
        rec_tail <= (rec_tail == REC_QUEUE_W'(REC_QUEUE - 1)) ? '0 : rec_tail + 1'b1;
      end
      if (rec_leaves) rec_head <= (rec_head == REC_QUEUE_W'(REC_QUEUE - 1)) ? '0 : rec_head + 1'b1;
      rec_held <= rec_held + (REC_QUEUE_W + 1)'(rec_in) - (REC_QUEUE_W + 1)'(rec_leaves);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half0_open <= 1'b0;
      in_record  <= 1'b0;
      have_prev  <= 1'b0;
    end else begin
      if (in_valid) half0_open <= !in_half;
      if (in_valid && !in_half) open_port <= in_port;
      if (tvalid && tready) begin
        in_record <= !tlast;
        if (!in_record) begin
          have_prev <= 1'b1;
          prev_pkt_id <= user.pkt_id;
          prev_sym <= user.sym;
          prev_sc <= user.sc;
        end
      end
    end
  end

  // INPUT
  one_port_at_a_time :
  assert property (@(posedge clk) disable iff (!armed) $onehot0({demap_valid, drsd_valid, erase_valid}));

  half1_on_half0_port :
  assert property (@(posedge clk) disable iff (!armed) in_valid && in_half |-> in_port == open_port);

  // RECORD PATH
  path_known :
  assert property (@(posedge clk) disable iff (!armed) rec_done |-> rec_path != 2'd3);

  erasure_on_erase_path :
  assert property (@(posedge clk) disable iff (!armed)
      rec_done |-> rec_erasure == (rec_path == PATH_ERASE));

  half0_then_half1 :
  assert property (@(posedge clk) disable iff (!armed) in_valid |-> in_half == half0_open);

  // BUFFER
  no_write_when_full :
  assert property (@(posedge clk) disable iff (!armed)
      buffer_write |-> (PTR_W + 1)'(wr_ptr - rd_ptr) < (PTR_W + 1)'(DEPTH));

  // OUTPUT HANDSHAKE
  tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid);

  beat_held :
  assert property (@(posedge clk) disable iff (!armed) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  // RECORD SHAPE
  keep_is_low_lanes :
  assert property (@(posedge clk) disable iff (!armed)
      tvalid |-> tkeep != '0 && (tkeep & (tkeep + 1'b1)) == '0);

  full_first_beat :
  assert property (@(posedge clk) disable iff (!armed) tvalid && !tlast |-> &tkeep);

  lanes_outside_keep_zero :
  assert property (@(posedge clk) disable iff (!armed) tvalid |-> (tdata & ~keep_bits) == '0);

  // RECORD ORDER
  first_record_at_origin :
  assert property (@(posedge clk) disable iff (!armed)
      tvalid && !in_record && user.first |-> user.sc == '0 && user.sym == '0);

  records_in_vector_order :
  assert property (@(posedge clk) disable iff (!armed)
      tvalid && !in_record && have_prev && !user.first && user.pkt_id == prev_pkt_id |->
      (user.sym == prev_sym && user.sc == prev_sc + 1'b1) ||
      (user.sym == prev_sym + 1'b1 && user.sc == '0));

  // One record leaves for every record that came in, in the order they came in.
  rec_queue_in_range :
  assert property (@(posedge clk) disable iff (!armed) rec_held < (REC_QUEUE_W + 1)'(REC_QUEUE));

  beat_has_record :
  assert property (@(posedge clk) disable iff (!armed) tvalid |-> rec_held != '0);

  record_leaves_in_input_order :
  assert property (@(posedge clk) disable iff (!armed)
      tvalid |-> user.pkt_id == rec_queue[rec_head].pkt_id && user.sym == rec_queue[rec_head].sym
      && user.sc == rec_queue[rec_head].sc && user.first == rec_queue[rec_head].first
      && user.last == rec_queue[rec_head].last);

  // COVER POINTS
  drsd_record :
  cover property (@(posedge clk) disable iff (!armed) rec_done && rec_path == PATH_DRSD);

  buffer_nearly_full :
  cover property (@(posedge clk) disable iff (!armed)
      (PTR_W + 1)'(wr_ptr - rd_ptr) >= (PTR_W + 1)'(DEPTH - 2));

  two_beat_record :
  cover property (@(posedge clk) disable iff (!armed) tvalid && !tlast);

  erasure_record :
  cover property (@(posedge clk) disable iff (!armed) tvalid && user.erasure);

endmodule

bind gmd_llr_assembler gmd_llr_assembler_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_llr_assembler_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .demap_valid (demap.valid),
    .demap_half  (demap.half),
    .drsd_valid  (drsd.valid),
    .drsd_half   (drsd.half),
    .erase_valid (erase.valid),
    .erase_half  (erase.half),
    .demap_tag   (demap.tag),
    .drsd_tag    (drsd.tag),
    .erase_tag   (erase.tag),
    .buffer_write(rec_valid),
    .rec_done    (credit.rec_done),
    .rec_path    (credit.rec_path),
    .rec_erasure (rec_erasure),
    .wr_ptr      (wr_ptr),
    .rd_ptr      (rd_ptr),
    .tdata       (m_axis_llr_tdata),
    .tkeep       (m_axis_llr_tkeep),
    .tuser       (m_axis_llr_tuser),
    .tvalid      (m_axis_llr_tvalid),
    .tready      (m_axis_llr_tready),
    .tlast       (m_axis_llr_tlast)
);
