// Order spacing, output beat pattern and factor contents of gmd_perm_chol.
module gmd_perm_chol_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic gram_valid,
    input logic gram_bank,
    input logic [SC_W-1:0] gram_sc,
    input logic [STREAM_CNT_W-1:0] gram_streams,
    input logic gram_pair,
    input logic order_valid,
    input logic order_bank,
    input logic [SC_W-1:0] order_sc,
    input logic [LAYERS-1:0][LAYER_IDX_W-1:0] order_order,  // used streams strongest first
    input logic chol_valid,
    input logic [1:0] chol_rot,
    input logic [SC_W-1:0] chol_sc,
    input rot_state_t chol_factor,
    input logic [P_W-1:0] chol_lambda_d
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

  localparam int unsigned RING_AW = $clog2(CHOL_RING);
  localparam int unsigned LAST_BEAT = CHOL_LATENCY + ROT_PERIOD * (ROTATIONS - 1);

  typedef logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm_t;

  // STREAM AND ROTATION COUNTS, KEPT LIKE THE UNIT'S RING
  logic [   CHOL_RING-1:0][STREAM_CNT_W-1:0] streams_at;
  logic [   CHOL_RING-1:0][STREAM_CNT_W-1:0] rotations_at;
  logic [   CHOL_RING-1:0]                   pair_at;
  logic [STREAM_CNT_W-1:0]                   gram_rotations;

  always_comb begin
    if (!gram_pair) gram_rotations = gram_streams;
    else if (gram_streams > STREAM_CNT_W'(2)) gram_rotations = STREAM_CNT_W'(PAIR_ROTATIONS);
    else gram_rotations = STREAM_CNT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (gram_valid) begin
      streams_at[{gram_bank, gram_sc[RING_AW-2:0]}]   <= gram_streams;
      rotations_at[{gram_bank, gram_sc[RING_AW-2:0]}] <= gram_rotations;
      pair_at[{gram_bank, gram_sc[RING_AW-2:0]}]      <= gram_pair;
    end
  end

  logic unused_sc;
  assign unused_sc = ^gram_sc[SC_W-1:RING_AW-1];

  // ORDER HISTORY
  logic  [     LAST_BEAT:1]                   order_age;
  logic  [     LAST_BEAT:1][        SC_W-1:0] order_sc_age;
  logic  [     LAST_BEAT:1][STREAM_CNT_W-1:0] order_streams_age;
  logic  [     LAST_BEAT:1][STREAM_CNT_W-1:0] order_rotations_age;
  logic  [     LAST_BEAT:1]                   order_pair_age;
  perm_t [     LAST_BEAT:1]                   order_list_age;
  logic  [   SC_PERIOD-1:1]                   recent;
  logic  [STREAM_CNT_W-1:0]                   streams;
  logic  [STREAM_CNT_W-1:0]                   rotations;
  logic                                       pair;
  perm_t                                      beat_order;

  always_ff @(posedge clk) begin
    if (!rst_n) order_age <= '0;
    else order_age <= {order_age[LAST_BEAT-1:1], order_valid};
    order_sc_age <= {order_sc_age[LAST_BEAT-1:1], order_sc};
    order_streams_age <= {
      order_streams_age[LAST_BEAT-1:1], streams_at[{order_bank, order_sc[RING_AW-2:0]}]
    };
    order_rotations_age <= {
      order_rotations_age[LAST_BEAT-1:1], rotations_at[{order_bank, order_sc[RING_AW-2:0]}]
    };
    order_pair_age <= {order_pair_age[LAST_BEAT-1:1], pair_at[{order_bank, order_sc[RING_AW-2:0]}]};
    order_list_age <= {order_list_age[LAST_BEAT-1:1], order_order};
  end

  assign recent = order_age[SC_PERIOD-1:1];

  // EXPECTED BEAT
  logic            beat_due;
  logic [     1:0] beat_rot;
  logic [SC_W-1:0] beat_sc;

  always_comb begin
    beat_due = 1'b0;
    beat_rot = '0;
    beat_sc = '0;
    streams = '0;
    rotations = '0;
    pair = 1'b0;
    beat_order = '0;
    for (int r = 0; r < int'(ROTATIONS); r++) begin
      if (order_age[CHOL_LATENCY+ROT_PERIOD*r]) begin
        beat_due = 1'b1;
        beat_rot = 2'(r);
        beat_sc = order_sc_age[CHOL_LATENCY+ROT_PERIOD*r];
        streams = order_streams_age[CHOL_LATENCY+ROT_PERIOD*r];
        rotations = order_rotations_age[CHOL_LATENCY+ROT_PERIOD*r];
        pair = order_pair_age[CHOL_LATENCY+ROT_PERIOD*r];
        beat_order = order_list_age[CHOL_LATENCY+ROT_PERIOD*r];
      end
    end
  end

  // INPUT CONTRACT
  order_spacing :
  assert property (@(posedge clk) disable iff (!armed) order_valid |-> !(|recent));

  // BEAT PATTERN
  beats_at_latency :
  assert property (@(posedge clk) disable iff (!armed) chol_valid == beat_due);

  beat_of_order :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid |-> chol_rot == beat_rot && chol_sc == beat_sc);

  rotations_count_up :
  assert property (@(posedge clk) disable iff (!armed) chol_valid && chol_rot != 2'd0 |-> $past(
      chol_valid, ROT_PERIOD
  ) && $past(
      chol_rot, ROT_PERIOD
  ) == chol_rot - 2'd1);

  // FACTOR CONTENTS
  unused_rotation_zero :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && STREAM_CNT_W'(chol_rot) >= rotations |-> chol_factor == '0);

  // Both soft layers of a pair rotation hold used streams, and the two rotations enumerate
  // different streams first.
  pair_soft_layers_used :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && pair && STREAM_CNT_W'(chol_rot) < rotations
      |-> STREAM_CNT_W'(chol_factor.perm[LAYERS-1]) < streams
      && STREAM_CNT_W'(chol_factor.perm[LAYERS-2]) < streams);

  pair_stream_count :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && pair |-> streams inside {[2 : 4]});

  pair_rotations_differ :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && pair && chol_rot == 2'd1 && rotations == STREAM_CNT_W'(PAIR_ROTATIONS)
      |-> chol_factor.perm[LAYERS-1] != $past(
      chol_factor.perm[LAYERS-1], ROT_PERIOD
  ));

  // Pairing rule: b and a of the rotation in layers 3 and 2, the hard streams from layer 1 down
  // in V-BLAST order, the unused streams from layer 0 up in index order.
  function automatic perm_t pair_rule(input perm_t order, input logic [STREAM_CNT_W-1:0] count,
                                      input logic [1:0] rot);
    perm_t perm;
    int    soft_b;
    int    soft_a;
    int    layer;
    case (count)
      STREAM_CNT_W'(4): begin
        soft_b = (rot == 2'd0) ? int'(order[0]) : int'(order[1]);
        soft_a = (rot == 2'd0) ? int'(order[3]) : int'(order[2]);
      end
      STREAM_CNT_W'(3): begin
        soft_b = (rot == 2'd0) ? int'(order[0]) : int'(order[2]);
        soft_a = (rot == 2'd0) ? int'(order[2]) : int'(order[1]);
      end
      default: begin
        soft_b = int'(order[0]);
        soft_a = int'(order[1]);
      end
    endcase
    perm = '0;
    perm[LAYERS-1] = LAYER_IDX_W'(soft_b);
    perm[LAYERS-2] = LAYER_IDX_W'(soft_a);
    layer = LAYERS - 3;
    for (int k = 0; k < LAYERS; k++) begin
      if (k < int'(count) && int'(order[k]) != soft_b && int'(order[k]) != soft_a) begin
        perm[layer] = order[k];
        layer--;
      end
    end
    layer = 0;
    for (int stream = 0; stream < LAYERS; stream++) begin
      if (stream >= int'(count)) begin
        perm[layer] = LAYER_IDX_W'(stream);
        layer++;
      end
    end
    return perm;
  endfunction

  pair_layer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chol_valid && pair && STREAM_CNT_W'(chol_rot) < rotations
      |-> chol_factor.perm == pair_rule(
      beat_order, streams, chol_rot
  ));

  // A used layer's pivot is at least lambda_D, so only a zero lambda_D leaves a zero r_ii.
  for (genvar i = 0; i < LAYERS; i++) begin : g_layer
    used_layer_diagonal :
    assert property (@(posedge clk) disable iff (!armed)
        chol_valid && STREAM_CNT_W'(chol_rot) < rotations && STREAM_CNT_W'(chol_factor.perm[i]) < streams
        && chol_lambda_d != '0 |-> chol_factor.r_diag[i] != '0);
  end

  // The smallest exponent marks an all-zero factor and nothing else.
  zero_factor_exponent :
  assert property (@(posedge clk) disable iff (!armed)
      chol_valid && STREAM_CNT_W'(chol_rot) < rotations
      |-> (chol_factor.r_exp == R_EXP_MIN) == (chol_factor.r_diag == '0 && chol_factor.r_off == '0));

endmodule

bind gmd_perm_chol gmd_perm_chol_chk u_perm_chol_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gram_valid   (gram.valid),
    .gram_bank    (gram.tag.bank),
    .gram_sc      (gram.tag.sc),
    .gram_streams (gram.tag.num_streams),
    .gram_pair    (gram.tag.pair),
    .order_valid  (order.valid),
    .order_bank   (order.bank),
    .order_sc     (order.sc),
    .order_order  (order.order),
    .chol_valid   (chol.valid),
    .chol_rot     (chol.rot),
    .chol_sc      (chol.sc),
    .chol_factor  (chol.factor),
    .chol_lambda_d(chol.lambda_d)
);
