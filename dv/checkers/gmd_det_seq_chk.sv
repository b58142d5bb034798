// Handshake, ordering and flow-control invariants of gmd_det_seq, bound to every instance.
module gmd_det_seq_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::VEC_PERIOD;
#(
    parameter int unsigned AXIS_W   = 256,
    parameter int unsigned CREDITS  = 64,
    parameter int unsigned CREDIT_W = 7
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  AXIS_W-1:0]               tdata,
    input logic                              tvalid,
    input logic                              tready,
    input logic                              tlast,
    input logic                              take,
    input path_e                             take_path,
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
    input logic                              erase_valid,
    input logic                              erase_half,
    input logic                              line_valid,
    input logic                              line_erase,
    input logic                              rec_done,
    input path_e                             rec_path,
    input logic [CREDIT_W-1:0]               credits,
    input logic [         2:0][CREDIT_W-1:0] inflight
);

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
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  no_take_between_halves :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take);

  // PACKETS
  head_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> !active);

  // ONE OUTPUT PER TAKEN VECTOR
  take_yields_output :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ##TAKE_TO_OUTPUT out_first_half);

  output_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) out_first_half |-> $past(
      take, TAKE_TO_OUTPUT
  ));

  one_path_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({det_valid, drsd_valid, erase_valid}));

  output_on_take_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_first_half |-> $past(take_path, TAKE_TO_OUTPUT) ==
      (drsd_first ? PATH_DRSD : erase_first ? PATH_ERASE : PATH_MMSE));

  det_halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) det_first |=> det_valid && det_half);

  drsd_halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) drsd_first |=> drsd_valid && drsd_half);

  erase_halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) erase_first |=> erase_valid && erase_half);

  // DRSD RATE
  drsd_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) drsd_take |=> !take [* VEC_PERIOD - 1]);

  drsd_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      drsd_first |=> !drsd_first [* VEC_PERIOD - 1]);

  // STATE READS
  word1_follows_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && !rd_word |=> rd_req && rd_word && $stable(
      rd_sc
  ) && $stable(
      rd_bank
  ));

  response_matches_line :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == (line_valid && !line_erase));

  one_release_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_release && last_read_release));

  // ABORT ANSWER
  abort_answered :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> abort_hit != abort_miss);

  answer_needs_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_hit || abort_miss |-> $past(abort));

  // CREDITS AND PATHS
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(CREDITS));

  one_path_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {inflight[2] != '0, inflight[1] != '0, inflight[0] != '0}
  ));

  // Records of different paths can never pass each other when every take finds the other
  // paths empty.
  take_on_idle_paths :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (take_path == PATH_MMSE || inflight[PATH_MMSE] == '0) &&
      (take_path == PATH_DRSD || inflight[PATH_DRSD] == '0) &&
      (take_path == PATH_ERASE || inflight[PATH_ERASE] == '0));

  record_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done |-> inflight[rec_path] != '0);

  // COVER POINTS
  abort_hit_seen :
  cover property (@(posedge clk) disable iff (!rst_n) abort_hit);

  abort_with_take :
  cover property (@(posedge clk) disable iff (!rst_n) abort && take);

  waiting_for_credits :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && active && credits < CREDIT_W'(2));

  erasure_soon_after_mmse :
  cover property (@(posedge clk) disable iff (!rst_n) erase_valid && $past(det_valid, 8));

  drsd_after_mmse :
  cover property (@(posedge clk) disable iff (!rst_n) drsd_take && $past(rec_done && rec_path == PATH_MMSE));

  mmse_after_drsd :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && take_path == PATH_MMSE && $past(rec_done && rec_path == PATH_DRSD));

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
    .erase_valid      (erase.valid),
    .erase_half       (erase.half),
    .line_valid       (dl_valid[STATE_RD_LAT-1]),
    .line_erase       (dl_erase[STATE_RD_LAT-1]),
    .rec_done         (credit.rec_done),
    .rec_path         (credit.rec_path),
    .credits          (credits),
    .inflight         (inflight)
);
