// Interface timing and rotation order of gmd_drsd_front, bound to every instance.
module gmd_drsd_front_chk
  import gmd_pkg::*;
#(
    parameter int unsigned LATENCY = gmd_drsd_pkg::DET_FRONT_LATENCY  // half 0 in to rotation 0 out
) (
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input logic     in_half,
    input vec_tag_t in_tag,
    input prior_rec_t in_prior,
    input logic     out_valid,
    input logic [1:0] out_rot,
    input logic     out_last,
    input vec_tag_t out_tag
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

  localparam int unsigned PAIR_STEP = gmd_drsd_pkg::PAIR_SLICES;  // cycles between pair rotations
  localparam int unsigned HISTORY = LATENCY + PAIR_STEP * (gmd_drsd_pkg::PAIR_ROTATIONS - 1);
  localparam int unsigned COUNT_W = $clog2(HISTORY + 1);
  localparam int unsigned PENDING_W = 8;
  localparam logic [LLR_W-1:0] LLR_MIN_CODE = {1'b1, {(LLR_W - 1) {1'b0}}};

  // A prior of -128 in a bit the record uses, which the sequencer must have read as -127
  function automatic logic any_min_prior(input prior_rec_t prior, input vec_tag_t tag);
    for (int s = 0; s < gmd_drsd_pkg::ROTATIONS; s++) begin
      for (int j = 0; j < gmd_drsd_pkg::PRIOR_SLOTS; j++) begin
        if (s < int'(tag.num_streams) && j < 2 * int'(qam_axis_bits(tag.qam[s]))
            && prior[s][j] == LLR_MIN_CODE) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Rotations a vector makes in its own form
  function automatic logic [STREAM_CNT_W-1:0] rotations_of(input vec_tag_t tag);
    if (!tag.pair) return tag.num_streams;
    if (tag.num_streams > STREAM_CNT_W'(2)) return STREAM_CNT_W'(gmd_drsd_pkg::PAIR_ROTATIONS);
    return STREAM_CNT_W'(1);
  endfunction

  logic [COUNT_W-1:0] since_reset;
  logic               in_start;
  logic [HISTORY-1:0] start_history;
  vec_tag_t [HISTORY-1:0] tag_history;
  logic [PENDING_W-1:0] pending;  // rotations in, not yet out
  logic               seen_vector;
  logic               last_pair;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  assign in_start = in_valid && !in_half;

  // INPUT HALVES AND RATE
  in_half_one_follows :
  assert property (in_start |=> in_valid && in_half);
  in_half_zero_leads :
  assert property (in_valid && in_half |-> $past(in_start));
  in_vector_rate :
  assert property (in_start |=> !in_start [* 3]);
  in_pair_rate :
  assert property (in_start && in_tag.pair |=> !in_start [* gmd_drsd_pkg::PAIR_VEC_PERIOD - 1]);
  in_pair_stream_count :
  assert property (in_valid && in_tag.pair |-> in_tag.num_streams inside {[2 : 4]});
  in_stream_count :
  assert property (in_valid |-> in_tag.num_streams inside {[1 : 4]});
  in_no_erasure :
  assert property (in_valid |-> !in_tag.erasure);
  in_prior_no_min_code :
  assert property (in_valid |-> !any_min_prior(in_prior, in_tag));

  // A change of form comes only once the last rotation of the other form is on the output or
  // gone. The front end itself needs only the rates above, but the lanes and the minimum tracker
  // after it need the drain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      seen_vector <= 1'b0;
    end else begin
      pending <= pending + (in_start ? PENDING_W'(rotations_of(in_tag)) : '0)
                 - PENDING_W'(out_valid);
      if (in_start) seen_vector <= 1'b1;
    end
    if (in_start) last_pair <= in_tag.pair;
  end

  in_form_change_drained :
  assert property (in_start && seen_vector && in_tag.pair != last_pair
                   |-> pending == PENDING_W'(out_valid));

  // ROTATION ORDER
  out_rot_in_range :
  assert property (out_valid |-> {2'b00, out_rot} < rotations_of(out_tag));
  out_last_marks_final :
  assert property (out_valid |-> out_last == ({2'b00, out_rot} == rotations_of(out_tag) - 1'b1));
  out_rot_follows :
  assert property (out_valid && !out_tag.pair && !out_last
                   |=> out_valid && out_rot == $past(out_rot) + 1'b1);
  out_rot_preceded :
  assert property (out_valid && !out_tag.pair && out_rot != '0
                   |-> $past(out_valid) && !$past(out_last));
  out_tag_whole_vector :
  assert property (out_valid && !out_tag.pair && out_rot != '0 |-> out_tag == $past(out_tag));

  // PAIR ROTATION ORDER
  out_pair_idle_after :
  assert property (out_valid && out_tag.pair |=> !out_valid [* PAIR_STEP - 1]);
  out_pair_rot_follows :
  assert property (out_valid && out_tag.pair && !out_last
                   |-> ##PAIR_STEP out_valid && out_rot == $past(out_rot, PAIR_STEP) + 1'b1);
  out_pair_rot_preceded :
  assert property (out_valid && out_tag.pair && out_rot != '0
                   |-> $past(out_valid, PAIR_STEP) && !$past(out_last, PAIR_STEP));
  out_pair_tag_whole_vector :
  assert property (out_valid && out_tag.pair && out_rot != '0
                   |-> out_tag == $past(out_tag, PAIR_STEP));

  // FIXED LATENCY
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(HISTORY)) since_reset <= since_reset + 1'b1;
  end

  always_ff @(posedge clk) begin
    start_history <= {start_history[HISTORY-2:0], in_start};
    tag_history   <= {tag_history[HISTORY-2:0], in_tag};
  end

  out_first_delay :
  assert property ((out_valid && out_rot == '0) == (since_reset >= COUNT_W'(LATENCY)
                                                   && start_history[LATENCY-1]));
  out_tag_delay :
  assert property (out_valid && out_rot == '0 |-> out_tag == tag_history[LATENCY-1]);

  // Rotation 1 of a pair vector of 3 or 4 streams, PAIR_STEP cycles after rotation 0
  out_pair_second_delay :
  assert property ((out_valid && out_tag.pair && out_rot == 2'd1)
                   == (since_reset == COUNT_W'(HISTORY) && start_history[HISTORY-1]
                       && tag_history[HISTORY-1].pair
                       && tag_history[HISTORY-1].num_streams > STREAM_CNT_W'(2)));

  // PAIR COVER POINTS
  for (genvar n = 2; n <= 4; n++) begin : g_pair_streams
    pair_vector_streams :
    cover property (in_start && in_tag.pair && in_tag.num_streams == STREAM_CNT_W'(n));
  end

  pair_full_rate :
  cover property (in_start && in_tag.pair
                  && $past(in_start && in_tag.pair, gmd_drsd_pkg::PAIR_VEC_PERIOD));
  pair_second_rotation :
  cover property (out_valid && out_tag.pair && out_rot == 2'd1);
  pair_single_rotation :
  cover property (out_valid && out_tag.pair && out_rot == '0 && out_last);
  pair_after_one_stream :
  cover property (in_start && seen_vector && in_tag.pair && !last_pair);
  one_stream_after_pair :
  cover property (in_start && seen_vector && !in_tag.pair && last_pair);
  pair_with_priors :
  cover property (in_start && in_tag.pair && in_prior != '0);

endmodule

bind gmd_drsd_front gmd_drsd_front_chk u_drsd_front_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (det.valid),
    .in_half  (det.half),
    .in_tag   (det.tag),
    .in_prior (det.prior),
    .out_valid(rot.valid),
    .out_rot  (rot.rot.rot),
    .out_last (rot.rot.last_rot),
    .out_tag  (rot.tag)
);
