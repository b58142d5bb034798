// Input contract, core handshake and state word order of gmd_inverter.
module gmd_inverter_chk
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
(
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
    input logic               state_valid,
    input logic               state_word,
    input logic               state_bank,
    input logic [   SC_W-1:0] state_sc,
    input logic               state_ill
);

  // HISTORY
  // Properties that look back across a reset only start once the history is clean.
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
  assert property (@(posedge clk) disable iff (!rst_n) gram_valid |-> since_gram >= 4'd8);

  // SCHEDULE
  launch_on_phase :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> phase == PHASE_W'(PERIOD - 1));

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
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !(|sent_valid[2:0]));

  core_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      rsp_valid == sent_valid[LDL_LATENCY-1]);

  core_tag_returned :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      rsp_valid |-> rsp_tag == sent_tag[LDL_LATENCY-1]);

  // POST-PROCESSING READY BEFORE THE WORDS
  post_before_words :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> post_fresh && post_sc_q == wr_sc);

  // STATE WORD ORDER
  word_one_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) $past(
      state_valid && !state_word, 4
  ) |-> state_valid && state_word && state_sc == $past(
      state_sc, 4
  ) && state_bank == $past(
      state_bank, 4
  ));

  word_zero_precedes :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      state_valid && state_word |-> $past(
      state_valid && !state_word, 4
  ));

  ill_with_word_one :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid && state_ill |-> state_word);

endmodule

bind gmd_inverter gmd_inverter_chk u_inverter_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .launch     (launch),
    .gram_valid (gram.valid),
    .req_valid  (ldl.req_valid),
    .req_tag    (ldl.req_tag),
    .rsp_valid  (ldl.rsp_valid),
    .rsp_tag    (ldl.rsp_tag),
    .post_done  (post_done),
    .post_sc    (post_sc),
    .wr_en      (wr_en),
    .wr_word    (wr_word),
    .wr_sc      (wr_tag.sc),
    .state_valid(state_wr.valid),
    .state_word (state_wr.word),
    .state_bank (state_wr.bank),
    .state_sc   (state_wr.sc),
    .state_ill  (state_wr.ill)
);
