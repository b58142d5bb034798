// Input contract, core handshake and state word order of gmd_inverter.
module gmd_inverter_chk
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [PHASE_W-1:0] phase,
    input logic               launch,
    input logic               gram_valid,
    input logic               req_valid,
    input logic [     SC_W:0] req_tag,
    input logic               rsp_valid,
    input logic [     SC_W:0] rsp_tag,
    input logic               post_done,
    input logic [   SC_W-1:0] post_sc,
    input logic               wr_en,
    input logic               wr_word,
    input logic [   SC_W-1:0] wr_sc,
    input logic               order_valid,
    input logic [   SC_W-1:0] order_sc,
    input logic               chol_valid,
    input logic [        1:0] chol_rot,
    input logic [   SC_W-1:0] chol_sc,
    input logic               state_valid,
    input logic               state_word,
    input logic               state_bank,
    input logic [   SC_W-1:0] state_sc,
    input logic               state_ill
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

  // HISTORY
  // Properties that look back across a reset only start once the history is clean.
  localparam bit BLOCK = (NUM_STREAMS > DIM);
  localparam int unsigned T_FIXED = t_word(LDL_LATENCY, BLOCK);
  localparam int unsigned HISTORY = LDL_LATENCY + 1;
  localparam int unsigned COUNT_W = $clog2(HISTORY + 1);

  logic [COUNT_W-1:0] since_reset;
  logic [        3:0] since_gram;
  logic [   SC_W-1:0] post_sc_q;
  logic               post_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
      since_gram  <= 4'hf;
      post_fresh  <= 1'b0;
    end else begin
      if (since_reset != COUNT_W'(HISTORY)) since_reset <= since_reset + 1'b1;
      if (gram_valid) since_gram <= 4'd1;
      else if (since_gram != 4'hf) since_gram <= since_gram + 1'b1;
      if (post_done) post_fresh <= 1'b1;
      else if (wr_en && wr_word) post_fresh <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (post_done) post_sc_q <= post_sc;
  end

  logic settled;
  assign settled = (since_reset == COUNT_W'(HISTORY));

  // INPUT CONTRACT
  gram_spacing :
  assert property (@(posedge clk) disable iff (!armed) gram_valid |-> since_gram >= 4'd8);

  // SCHEDULE
  launch_on_phase :
  assert property (@(posedge clk) disable iff (!armed) launch |-> phase == PHASE_W'(PERIOD - 1));

  // CORE HANDSHAKE
  // Requests are replayed through a delay line of the core's latency.
  logic [LDL_LATENCY-1:0]         sent_valid;
  logic [LDL_LATENCY-1:0][SC_W:0] sent_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) sent_valid <= '0;
    else sent_valid <= {sent_valid[LDL_LATENCY-2:0], req_valid};
    sent_tag <= {sent_tag[LDL_LATENCY-2:0], req_tag};
  end

  core_request_spacing :
  assert property (@(posedge clk) disable iff (!armed) req_valid |-> !(|sent_valid[2:0]));

  core_fixed_latency :
  assert property (@(posedge clk) disable iff (!armed || !settled)
      rsp_valid == sent_valid[LDL_LATENCY-1]);

  core_tag_returned :
  assert property (@(posedge clk) disable iff (!armed || !settled)
      rsp_valid |-> rsp_tag == sent_tag[LDL_LATENCY-1]);

  // POST-PROCESSING READY BEFORE THE WORDS
  post_before_words :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> post_fresh && post_sc_q == wr_sc);

  // STATE WORD ORDER
  word_one_follows :
  assert property (@(posedge clk) disable iff (!armed || !settled) $past(
      state_valid && !state_word, 4
  ) |-> state_valid && state_word && state_sc == $past(
      state_sc, 4
  ) && state_bank == $past(
      state_bank, 4
  ));

  word_zero_precedes :
  assert property (@(posedge clk) disable iff (!armed || !settled)
      state_valid && state_word |-> $past(
      state_valid && !state_word, 4
  ));

  ill_with_word_one :
  assert property (@(posedge clk) disable iff (!armed) state_valid && state_ill |-> state_word);

  // ONE WRITE OFFSET IN BOTH MODES
  // A requests are replayed through a delay line of the fixed write offset.
  logic [T_FIXED-1:0] a_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) a_sent <= '0;
    else a_sent <= {a_sent[T_FIXED-2:0], req_valid && !req_tag[SC_W]};
  end

  // Two paths of different length would put two words into one cycle, and the port would lose
  // one of them silently, so the spacing of the writes is checked instead.
  one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!armed || !settled)
      state_valid |-> !$past(state_valid, 1) && !$past(state_valid, 2) && !$past(state_valid, 3));

  word_zero_at_fixed_offset :
  assert property (@(posedge clk) disable iff (!armed)
      (state_valid && !state_word) == a_sent[T_FIXED-1]);

  // PERMUTED CHOLESKY HANDSHAKE
  localparam int unsigned CHOL_HISTORY = CHOL_LATENCY + 1;

  logic [CHOL_HISTORY-1:0]           order_sent;
  logic [CHOL_HISTORY-1:0][SC_W-1:0] order_sent_sc;
  logic [               2:0]         since_rot_zero;
  logic [               1:0]         last_rot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_sent     <= '0;
      since_rot_zero <= 3'd7;
      last_rot       <= 2'd3;
    end else begin
      order_sent <= {order_sent[CHOL_HISTORY-2:0], order_valid};
      if (chol_valid && chol_rot == 2'd0) since_rot_zero <= 3'd1;
      else if (since_rot_zero != 3'd7) since_rot_zero <= since_rot_zero + 1'b1;
      if (chol_valid) last_rot <= chol_rot;
    end
    order_sent_sc <= {order_sent_sc[CHOL_HISTORY-2:0], order_sc};
  end

  rotation_zero_after_order :
  assert property (@(posedge clk) disable iff (!armed)
      (chol_valid && chol_rot == 2'd0) == order_sent[CHOL_LATENCY-1]);

  rotation_zero_of_order :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && chol_rot == 2'd0 |-> chol_sc == order_sent_sc[CHOL_LATENCY-1]);

  rotations_in_sequence :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && chol_rot != 2'd0 |-> chol_rot == last_rot + 2'd1 &&
      32'(since_rot_zero) <= ROT_SPREAD);

endmodule

bind gmd_inverter gmd_inverter_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_inverter_chk (
    .clk        (clk),
    .rst_n      (rst_n_q),
    .phase      (phase),
    .launch     (launch),
    .gram_valid (gram.valid),
    .req_valid  (ldl.req_valid),
    .req_tag    (ldl.req_tag),
    .rsp_valid  (ldl.rsp_valid),
    .rsp_tag    (ldl.rsp_tag),
    .post_done  (post_done),
    .post_sc    (post_out_tag[SC_W-1:0]),
    .wr_en      (wr_en),
    .wr_word    (wr_word),
    .wr_sc      (wr_tag.sc),
    .order_valid(order.valid),
    .order_sc   (order.sc),
    .chol_valid (chol.valid),
    .chol_rot   (chol.rot),
    .chol_sc    (chol.sc),
    .state_valid(state_wr.valid),
    .state_word (state_wr.word),
    .state_bank (state_wr.bank),
    .state_sc   (state_wr.sc),
    .state_ill  (state_wr.ill)
);
