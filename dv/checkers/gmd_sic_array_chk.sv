// Rotation and slice order, fixed latency and candidate pass-through of gmd_sic_array.
module gmd_sic_array_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned LATENCY = 17
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [1:0] in_rot,
    input logic in_last_rot,
    input logic [QAM_W-1:0] in_qam,
    input ufloat_t in_lambda_inv,
    input logic in_ill,
    input vec_tag_t in_tag,
    input slot_prior_t in_prior,
    input logic [MAX_CANDS-1:0] in_cand_valid,
    input point_t [MAX_CANDS-1:0] in_cand,
    input logic [LAYERS-1:0][LAYER_IDX_W-1:0] in_perm,
    input logic [SLICE_W-1:0] in_slice,
    input logic in_last_slice,
    input logic [QAM_W-1:0] in_qam2,  // layer 2's code in either form
    input slot_prior_t in_prior2,  // layer 2's priors in either form
    input point_t [MAX_CANDS-1:0] in_cand2,
    input logic out_valid,
    input logic [1:0] out_rot,
    input logic out_last_rot,
    input logic [QAM_W-1:0] out_qam,
    input ufloat_t out_lambda_inv,
    input logic out_ill,
    input vec_tag_t out_tag,
    input slot_prior_t out_prior,
    input logic [MAX_CANDS-1:0] out_cand_valid,
    input point_t [MAX_CANDS-1:0] out_cand,
    input logic [LAYERS-1:0][LAYER_IDX_W-1:0] out_perm,
    input logic [SLICE_W-1:0] out_slice,
    input logic out_last_slice,
    input logic [QAM_W-1:0] out_qam2,
    input slot_prior_t out_prior2,
    input point_t [MAX_CANDS-1:0] out_cand2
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

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  logic [COUNT_W-1:0] since_reset;
  logic [        1:0] next_rot;
  logic               in_pair;
  logic               rot_end;
  logic               vector_end;
  logic               vector_open;
  logic               open_pair;
  logic               last_form;
  logic [COUNT_W-1:0] since_input;
  logic               rot_any;
  logic               rot_empty_slice;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  assign in_pair    = in_tag.pair;
  assign rot_end    = in_valid && (!in_pair || in_last_slice);
  assign vector_end = rot_end && in_last_rot;

  // A one-stream rotation ends in its own cycle, and a pair rotation with its last slice.
  always_ff @(posedge clk) begin
    if (!rst_n) next_rot <= '0;
    else if (rot_end) next_rot <= in_last_rot ? 2'd0 : in_rot + 2'd1;
  end

  // FORM STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_open <= 1'b0;
      open_pair   <= 1'b0;
      last_form   <= 1'b0;
      since_input <= COUNT_W'(LATENCY);
    end else if (in_valid) begin
      vector_open <= !vector_end;
      open_pair   <= in_pair;
      last_form   <= in_pair;
      since_input <= '0;
    end else if (since_input != COUNT_W'(LATENCY)) begin
      since_input <= since_input + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rot_any         <= (in_pair && in_slice != '0 && rot_any) || in_cand_valid != '0;
      rot_empty_slice <= (in_pair && in_slice != '0 && rot_empty_slice) || in_cand_valid == '0;
    end
  end

  // INPUT
  rotations_in_order :
  assert property (in_valid |-> in_rot == next_rot);
  fourth_rotation_is_last :
  assert property (in_valid && in_rot == 2'd3 |-> in_last_rot);
  candidates_packed :
  assert property (in_valid |-> (in_cand_valid & (in_cand_valid + 1'b1)) == '0);
  one_stream_candidates :
  assert property (in_valid && !in_pair |-> in_cand_valid != '0);

  // PAIR SLICES
  // The candidate generator may leave a slice of a pair rotation empty, but not all four.
  one_stream_form_fields :
  assert property (in_valid && !in_pair |-> in_slice == '0 && in_last_slice && in_cand2 == '0);
  last_slice_is_fourth :
  assert property (in_valid && in_pair |-> in_last_slice == (in_slice == SLICE_W'(PAIR_SLICES - 1)));
  slices_consecutive :
  assert property (in_valid && in_pair && !in_last_slice |=> in_valid && in_pair
      && in_slice == $past(
      in_slice
  ) + 1'b1 && in_rot == $past(
      in_rot
  ));
  slice_0_starts_rotation :
  assert property (in_valid && in_pair && in_slice != '0 |-> $past(
      in_valid && in_tag.pair && !in_last_slice
  ));
  pair_rotation_has_candidates :
  assert property (in_valid && in_pair && in_last_slice |-> in_cand_valid != '0 || (in_slice != '0 && rot_any));
  pair_rotations_bound :
  assert property (in_valid && in_pair |-> in_rot < 2'(PAIR_ROTATIONS));
  second_pair_rotation_is_last :
  assert property (in_valid && in_pair && in_rot == 2'(PAIR_ROTATIONS - 1) |-> in_last_rot);
  form_kept_in_vector :
  assert property (in_valid && vector_open |-> in_pair == open_pair);

  // The forms change only with the lanes empty, because the sequencer lets the DRSD path drain.
  form_change_drained :
  assert property (in_valid && in_pair != last_form |-> since_input == COUNT_W'(LATENCY));

  // FIXED LATENCY
  // A rotation is taken in every cycle, and each one leaves exactly LATENCY cycles later.
  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(in_valid, LATENCY)));
  out_rot_delay :
  assert property (out_valid |-> out_rot == $past(
      in_rot, LATENCY
  ) && out_last_rot == $past(
      in_last_rot, LATENCY
  ));
  out_state_delay :
  assert property (out_valid |-> out_qam == $past(
      in_qam, LATENCY
  ) && out_lambda_inv == $past(
      in_lambda_inv, LATENCY
  ) && out_ill == $past(
      in_ill, LATENCY
  ));
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));
  out_prior_delay :
  assert property (out_valid |-> out_prior == $past(in_prior, LATENCY));

  out_slice_delay :
  assert property (out_valid |-> out_slice == $past(
      in_slice, LATENCY
  ) && out_last_slice == $past(
      in_last_slice, LATENCY
  ) && out_perm == $past(
      in_perm, LATENCY
  ));
  out_second_stream :
  assert property (out_valid |-> out_qam2 == $past(
      in_tag.pair ? in_qam2 : '0, LATENCY
  ) && out_prior2 == $past(
      in_tag.pair ? in_prior2 : '0, LATENCY
  ));

  // CANDIDATES
  candidates_pass :
  assert property (out_valid |-> out_cand_valid == $past(
      in_cand_valid, LATENCY
  ) && out_cand == $past(
      in_cand, LATENCY
  ) && out_cand2 == $past(
      in_cand2, LATENCY
  ));

  // PAIR COVERAGE
  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(2));
  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(3));
  cover property (vector_end && in_pair && in_tag.num_streams == STREAM_CNT_W'(4));
  cover property (rot_end && in_pair && in_tag.counter_hyp);
  cover property (rot_end && in_pair && (rot_empty_slice || in_cand_valid == '0));
  cover property (rot_end && in_pair && in_prior2 != '0);
  cover property (vector_end && in_pair ##1 in_valid && in_pair && in_slice == '0);
  cover property (in_valid && in_pair && !last_form);
  cover property (in_valid && !in_pair && last_form);

endmodule

bind gmd_sic_array gmd_sic_array_chk #(
    .LATENCY(gmd_sic_pkg::SIC_LATENCY)
) u_sic_array_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (cand.valid),
    .in_rot        (cand.rot.rot),
    .in_last_rot   (cand.rot.last_rot),
    .in_qam        (cand.rot.layer_qam[gmd_drsd_pkg::LAYERS-1]),
    .in_lambda_inv (cand.rot.lambda_inv),
    .in_ill        (cand.rot.ill),
    .in_tag        (cand.tag),
    .in_prior      (cand.rot.prior[gmd_drsd_pkg::LAYERS-1]),
    .in_cand_valid (cand.cand_valid),
    .in_cand       (cand.cand),
    .in_perm       (cand.rot.perm),
    .in_slice      (cand.slice),
    .in_last_slice (cand.last_slice),
    .in_qam2       (cand.rot.layer_qam[gmd_drsd_pkg::LAYERS-2]),
    .in_prior2     (cand.rot.prior[gmd_drsd_pkg::LAYERS-2]),
    .in_cand2      (cand.cand2),
    .out_valid     (metric.valid),
    .out_rot       (metric.rot),
    .out_last_rot  (metric.last_rot),
    .out_qam       (metric.qam),
    .out_lambda_inv(metric.lambda_inv),
    .out_ill       (metric.ill),
    .out_tag       (metric.tag),
    .out_prior     (metric.prior),
    .out_cand_valid(metric.cand_valid),
    .out_cand      (metric.cand),
    .out_perm      (metric.perm),
    .out_slice     (metric.slice),
    .out_last_slice(metric.last_slice),
    .out_qam2      (metric.qam2),
    .out_prior2    (metric.prior2),
    .out_cand2     (metric.cand2)
);
