// Interface timing and candidate packing of gmd_cand_gen, bound to every instance.
module gmd_cand_gen_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned LATENCY = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input rot_t                 in_rot,
    input vec_tag_t             in_tag,
    input logic                 out_valid,
    input rot_t                 out_rot,
    input vec_tag_t             out_tag,
    input logic [MAX_CANDS-1:0] out_cand_valid,
    input point_t [MAX_CANDS-1:0] out_cand
);

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);
  localparam int unsigned SOFT = LAYERS - 1;
  localparam int unsigned NEAREST = 16;
  localparam int unsigned LABEL_W = 6;  // both axes of 64-QAM

  logic [COUNT_W-1:0] since_reset;
  int unsigned        count;
  logic [QAM_W-1:0]   code;

  logic [LABEL_W-1:0] member_and;
  logic [LABEL_W-1:0] member_or;
  logic [LABEL_W-1:0] fixed_bits;  // label bits shared by the 16 nearest
  logic [LABEL_W-1:0] countered;
  int unsigned        fixed_count;
  logic               members_distinct;
  logic               extras_distinct;
  logic               extras_opposed;
  logic               levels_legal;
  logic               index_order;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign count = $countones(out_cand_valid);
  assign code  = out_rot.layer_qam[SOFT];

  // POINT LABELS
  function automatic logic [2:0] axis_label(input logic signed [LEVEL_W-1:0] level);
    int index;
    index = (int'(level) + 7) / 2;
    return 3'(index ^ (index >> 1));
  endfunction

  function automatic logic [LABEL_W-1:0] labels(input point_t point);
    return {axis_label(point.i), axis_label(point.q)};
  endfunction

  function automatic logic level_ok(input logic signed [LEVEL_W-1:0] level, input int top);
    return level[0] && int'(level) >= -top && int'(level) <= top;
  endfunction

  // CANDIDATE SET
  always_comb begin
    int top;
    int bits;
    top = (1 << qam_axis_bits(code)) - 1;
    bits = qam_axis_bits(code);
    member_and = '1;
    member_or = '0;
    members_distinct = 1'b1;
    extras_distinct = 1'b1;
    extras_opposed = 1'b1;
    levels_legal = 1'b1;
    index_order = 1'b1;
    countered = '0;
    for (int s = 0; s < MAX_CANDS; s++) begin
      if (out_cand_valid[s]) begin
        if (!level_ok(out_cand[s].i, top) || !level_ok(out_cand[s].q, top)) levels_legal = 1'b0;
        if (s < (1 << (2 * bits)) && (int'(out_cand[s].i) != 2 * (s >> bits) - top
                                      || int'(out_cand[s].q) != 2 * (s & top) - top))
          index_order = 1'b0;
        for (int t = 0; t < s; t++) if (out_cand[s] == out_cand[t]) begin
          if (s < NEAREST) members_distinct = 1'b0;
          else extras_distinct = 1'b0;
        end
      end
    end
    for (int s = 0; s < NEAREST; s++) begin
      member_and &= labels(out_cand[s]);
      member_or |= labels(out_cand[s]);
    end
    fixed_bits = member_and | ~member_or;
    fixed_count = $countones(fixed_bits);
    for (int s = NEAREST; s < MAX_CANDS; s++) begin
      if (out_cand_valid[s]) begin
        if (((labels(out_cand[s]) ^ member_and) & fixed_bits) == '0) extras_opposed = 1'b0;
        countered |= (labels(out_cand[s]) ^ member_and) & fixed_bits;
      end
    end
  end

  // INPUT
  in_soft_constellation :
  assert property (in_valid |-> in_rot.layer_qam[SOFT] inside {QAM_4, QAM_16, QAM_64});
  in_soft_gain_sign :
  assert property (in_valid |-> !in_rot.g[SOFT][COEF_W-1]);

  // FIXED LATENCY
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(in_valid, LATENCY)));
  out_rot_delay :
  assert property (out_valid |-> out_rot == $past(in_rot, LATENCY));
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));

  // CANDIDATE LIST
  out_cands_packed :
  assert property (out_valid |-> (out_cand_valid & (out_cand_valid + 1'b1)) == '0);
  out_count_qpsk :
  assert property (out_valid && code == QAM_4 |-> count == 4);
  out_count_16qam :
  assert property (out_valid && code == QAM_16 |-> count == 16);
  out_count_64qam :
  assert property (out_valid && code == QAM_64 |-> count inside {[16 : MAX_CANDS]});
  out_count_no_counter_hyp :
  assert property (out_valid && code == QAM_64 && !out_tag.counter_hyp |-> count == 16);
  out_levels_legal :
  assert property (out_valid |-> levels_legal);
  out_full_set_in_index_order :
  assert property (out_valid && code inside {QAM_4, QAM_16} |-> index_order);

  // COUNTER-HYPOTHESES
  // At most two label bits can be shared by 16 distinct points of the 8 x 8 grid, so at most two
  // points survive the duplicate removal.
  out_nearest_distinct :
  assert property (out_valid && code == QAM_64 |-> members_distinct);
  out_fixed_bits_bound :
  assert property (out_valid && code == QAM_64 |-> fixed_count <= 2);
  out_counter_hyp_bound :
  assert property (out_valid && code == QAM_64 |-> count <= NEAREST + fixed_count);
  out_counter_hyp_new :
  assert property (out_valid && code == QAM_64 |-> extras_distinct);
  out_counter_hyp_opposes :
  assert property (out_valid && code == QAM_64 |-> extras_opposed);
  out_counter_hyp_covers :
  assert property (out_valid && code == QAM_64 && out_tag.counter_hyp |-> countered == fixed_bits);

endmodule

bind gmd_cand_gen gmd_cand_gen_chk u_cand_gen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (rot.valid),
    .in_rot        (rot.rot),
    .in_tag        (rot.tag),
    .out_valid     (cand.valid),
    .out_rot       (cand.rot),
    .out_tag       (cand.tag),
    .out_cand_valid(cand.cand_valid),
    .out_cand      (cand.cand)
);
