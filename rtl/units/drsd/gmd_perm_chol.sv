// Permuted Cholesky unit: DRSD floor and the rotations' factors of each DRSD subcarrier.
module gmd_perm_chol
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_perm_chol_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          gmd_gram_if.dst  gram,
          gmd_order_if.dst order,
          gmd_chol_if.src  chol
);

  localparam int unsigned S = gram.NUM_STREAMS;
  localparam int unsigned RING_AW = $clog2(CHOL_RING);
  localparam int unsigned CHAIN = chain_latency();
  localparam int unsigned JOIN = BEATS - 1;  // the second beat leaves the chain after the first
  localparam int unsigned NATURAL = FRONT_LATENCY + CHAIN + JOIN + EXP_LATENCY + 1;
  localparam int unsigned PAD = (CHOL_LATENCY > NATURAL) ? CHOL_LATENCY - NATURAL : 0;
  localparam int unsigned TAG_DEPTH = CHAIN + JOIN + EXP_LATENCY + PAD;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned BETA_W = $clog2(P_W + 1);
  localparam int unsigned RECIP_IN_W = 30;
  localparam int unsigned RECIP_OUT_W = 20;

  if (CHOL_LATENCY < NATURAL) begin : g_latency_check
    $error(
        "gmd_perm_chol: CHOL_LATENCY %0d is below the pipeline's %0d cycles", CHOL_LATENCY, NATURAL
    );
  end

  function automatic int unsigned upper_index(input int unsigned i, input int unsigned j);
    return i * S - (i * (i - 1)) / 2 + (j - i);
  endfunction

  typedef logic signed [P_W-1:0] p_comp_t;

  typedef struct packed {
    p_comp_t im;
    p_comp_t re;
  } p_cplx_t;

  // A block of P as held in the ring, diagonal real parts only
  typedef struct packed {
    logic                    pair;
    logic [ILL_SHIFT_W-1:0]  ill_shift;
    logic [STREAM_CNT_W-1:0] num_streams;
    logic [P_W-1:0]          lambda;
    p_cplx_t [OFF_PAIRS-1:0] off;
    p_comp_t [LAYERS-1:0]    diag;
  } ring_word_t;

  typedef logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm_t;

  // RING OF P
  ring_word_t ring_wdata;
  ring_word_t ring_rdata;
  logic       unused_tag;

  assign unused_tag = ^{gram.tag.sc[SC_W-1:RING_AW-1], gram.tag.last, gram.tag.e, gram.tag.drsd};

  always_comb begin
    ring_wdata.pair        = gram.tag.pair;
    ring_wdata.ill_shift   = gram.tag.ill_shift;
    ring_wdata.num_streams = gram.tag.num_streams;
    ring_wdata.lambda      = gram.tag.lambda;
    for (int i = 0; i < int'(LAYERS); i++) begin
      ring_wdata.diag[i] = gram.p_upper[upper_index(i, i)][P_W-1:0];
      for (int j = i + 1; j < int'(LAYERS); j++) begin
        ring_wdata.off[pair_index(i, j)] = gram.p_upper[upper_index(i, j)];
      end
    end
  end

  gmd_ram_1r1w #(
      .WIDTH($bits(ring_word_t)),
      .DEPTH(CHOL_RING)
  ) u_ring (
      .clk  (clk),
      .we   (gram.valid),
      .waddr({gram.tag.bank, gram.tag.sc[RING_AW-2:0]}),
      .wdata(ring_wdata),
      .re   (order.valid),
      .raddr({order.bank, order.sc[RING_AW-2:0]}),
      .rdata(ring_rdata)
  );

  // ORDER REGISTER
  logic             order_valid;
  logic  [SC_W-1:0] order_sc;
  perm_t            order_list;
  logic             order_ill;

  always_ff @(posedge clk) begin
    if (!rst_n) order_valid <= 1'b0;
    else order_valid <= order.valid;
  end

  always_ff @(posedge clk) begin
    order_sc   <= order.sc;
    order_list <= order.order;
    order_ill  <= order.ill;
  end

  // LAYER ORDER AND LARGEST USED PIVOT
  // Layer 3 holds the soft stream, the other used streams fill layers 2 down in the inverter's
  // order, and unused streams take the low layers by index.
  function automatic perm_t layer_perm(input perm_t strongest, input logic [LAYERS-1:0] used,
                                       input logic [LAYER_IDX_W-1:0] rot);
    perm_t perm;
    int    hard;
    int    padded;
    perm           = '0;
    hard           = int'(LAYERS) - 2;
    padded         = 0;
    perm[LAYERS-1] = rot;
    for (int i = 0; i < int'(LAYERS); i++) begin
      if (used[strongest[i]] && strongest[i] != rot && hard >= 0) begin
        perm[hard] = strongest[i];
        hard--;
      end
    end
    for (int s = 0; s < int'(LAYERS); s++) begin
      if (!used[s] && padded < int'(LAYERS)) begin
        perm[padded] = LAYER_IDX_W'(s);
        padded++;
      end
    end
    return perm;
  endfunction

  logic [LAYERS-1:0] read_used;
  logic [   P_W-1:0] read_max;

  always_comb begin
    read_max = '0;
    for (int s = 0; s < int'(LAYERS); s++) begin
      read_used[s] = STREAM_CNT_W'(s) < ring_rdata.num_streams;
      if (read_used[s] && P_W'(ring_rdata.diag[s]) > read_max) read_max = P_W'(ring_rdata.diag[s]);
    end
  end

  perm_t [ROTATIONS-1:0] read_perm;

  // Pair rotations 2 and 3 are never made and leave as zero factors, so their order is unused.
  always_comb begin
    for (int r = 0; r < int'(ROTATIONS); r++) begin
      if (ring_rdata.pair && r < int'(PAIR_ROTATIONS)) begin
        read_perm[r] = pair_layer_perm(order_list, ring_rdata.num_streams, r[0]);
      end else begin
        read_perm[r] = layer_perm(order_list, read_used, LAYER_IDX_W'(r));
      end
    end
  end

  logic                       front_valid;
  ring_word_t                 front_word;
  logic       [   LAYERS-1:0] front_used;
  logic       [      P_W-1:0] front_max;
  perm_t      [ROTATIONS-1:0] front_perm;
  logic       [     SC_W-1:0] front_sc;
  logic                       front_ill;

  always_ff @(posedge clk) begin
    if (!rst_n) front_valid <= 1'b0;
    else front_valid <= order_valid;
  end

  always_ff @(posedge clk) begin
    front_word <= ring_rdata;
    front_used <= read_used;
    front_max  <= read_max;
    front_perm <= read_perm;
    front_sc   <= order_sc;
    front_ill  <= order_ill;
  end

  // DRSD FLOOR
  logic [P_W-1:0] max_floor;

  assign max_floor = front_max >> DRSD_FLOOR_SHIFT;

  logic                       floor_valid;
  ring_word_t                 floor_word;
  logic       [   LAYERS-1:0] floor_used;
  perm_t      [ROTATIONS-1:0] floor_perm;
  logic       [     SC_W-1:0] floor_sc;
  logic                       floor_ill;
  logic       [      P_W-1:0] lambda_d;
  logic       [      P_W-1:0] raise;

  always_ff @(posedge clk) begin
    if (!rst_n) floor_valid <= 1'b0;
    else floor_valid <= front_valid;
  end

  always_ff @(posedge clk) begin
    floor_word <= front_word;
    floor_used <= front_used;
    floor_perm <= front_perm;
    floor_sc   <= front_sc;
    floor_ill  <= front_ill;
    if (max_floor > front_word.lambda) begin
      lambda_d <= max_floor;
      raise    <= max_floor - front_word.lambda;
    end else begin
      lambda_d <= front_word.lambda;
      raise    <= '0;
    end
  end

  // RAISED DIAGONAL AND RECIPROCAL INPUT
  logic [  BETA_W-1:0] beta;
  logic [THRESH_W-1:0] floor_threshold;

  always_comb begin
    beta = '0;
    for (int b = 0; b < int'(P_W); b++) begin
      if (lambda_d[b]) beta = BETA_W'(b + 1);
    end
  end

  assign floor_threshold = THRESH_W'(floor_word.lambda) << floor_word.ill_shift;

  logic                       hold_valid;
  p_comp_t [      LAYERS-1:0] hold_diag;
  p_cplx_t [   OFF_PAIRS-1:0] hold_off;
  logic    [      LAYERS-1:0] hold_used;
  perm_t   [   ROTATIONS-1:0] hold_perm;
  logic    [STREAM_CNT_W-1:0] hold_rotations;
  logic    [         P_W-1:0] hold_lambda_d;
  logic    [        SC_W-1:0] hold_sc;
  logic                       hold_ill;
  logic    [  RECIP_IN_W-1:0] recip_in;
  logic    [      BETA_W-1:0] hold_beta;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_valid <= 1'b0;
    else hold_valid <= floor_valid;
  end

  // The raised P stays put for the order's four rotations.
  always_ff @(posedge clk) begin
    if (floor_valid) begin
      for (int s = 0; s < int'(LAYERS); s++) begin
        hold_diag[s] <= floor_used[s] ? floor_word.diag[s] + p_comp_t'(raise) : floor_word.diag[s];
      end
      hold_off       <= floor_word.off;
      hold_used      <= floor_used;
      hold_perm      <= floor_perm;
      hold_rotations <= rotations_made(floor_word.pair, floor_word.num_streams);
      hold_lambda_d  <= lambda_d;
      hold_sc        <= floor_sc;
      hold_ill       <= floor_ill || (THRESH_W'(lambda_d) > floor_threshold);
      hold_beta      <= beta;
      if (beta > BETA_W'(RECIP_IN_W))
        recip_in <= RECIP_IN_W'(lambda_d >> (beta - BETA_W'(RECIP_IN_W)));
      else recip_in <= RECIP_IN_W'(lambda_d << (BETA_W'(RECIP_IN_W) - beta));
    end
  end

  // ORDER SLOTS
  // Per-subcarrier fields wait here until rotation 3 leaves, addressed by a count of orders.
  logic    [     SLOT_W-1:0]           slot_next;
  logic    [     SLOT_W-1:0]           recip_slot;
  logic    [     BETA_W-1:0]           recip_beta;
  logic                                recip_valid;
  logic    [RECIP_OUT_W-1:0]           recip_out;

  logic    [      SLOTS-1:0][SC_W-1:0] slot_sc;
  logic    [      SLOTS-1:0]           slot_ill;
  logic    [      SLOTS-1:0][ P_W-1:0] slot_lambda_d;
  ufloat_t [      SLOTS-1:0]           slot_lambda_inv;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_next <= '0;
    else if (hold_valid) slot_next <= slot_next + 1'b1;
  end

  gmd_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip (
      .clk  (clk),
      .in_x (recip_in),
      .out_y(recip_out)
  );

  gmd_ldl_delay #(
      .W    (1 + SLOT_W + BETA_W),
      .DEPTH(RECIP_LATENCY)
  ) u_recip_wait (
      .clk     (clk),
      .in_data ({hold_valid, slot_next, hold_beta}),
      .out_data({recip_valid, recip_slot, recip_beta})
  );

  always_ff @(posedge clk) begin
    if (hold_valid) begin
      slot_sc[slot_next]       <= hold_sc;
      slot_ill[slot_next]      <= hold_ill;
      slot_lambda_d[slot_next] <= hold_lambda_d;
    end
    if (recip_valid) begin
      if (recip_beta == '0) begin
        slot_lambda_inv[recip_slot].mant <= '1;
        slot_lambda_inv[recip_slot].exp  <= FEXP_W'((1 << (FEXP_W - 1)) - 1);
      end else begin
        slot_lambda_inv[recip_slot].mant <= FMANT_W'(recip_out >> 4);
        slot_lambda_inv[recip_slot].exp  <= FEXP_W'(RECIP_IN_W) - FEXP_W'(recip_beta);
      end
    end
  end

  // ROTATION ISSUE
  // Rotation r of an order enters the factorization 2r cycles after the raised P is held, as
  // two beats on consecutive cycles.
  localparam int unsigned ISSUE_BEATS = ROT_PERIOD * ROTATIONS;

  logic [ISSUE_BEATS-1:0] issue_age;
  logic [  ROTATIONS-1:0] issue_rot;
  logic [     SLOT_W-1:0] issue_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) issue_age[ISSUE_BEATS-1:1] <= '0;
    else issue_age[ISSUE_BEATS-1:1] <= issue_age[ISSUE_BEATS-2:0];
  end

  assign issue_age[0] = hold_valid;

  for (genvar r = 0; r < ROTATIONS; r++) begin : g_issue
    assign issue_rot[r] = issue_age[ROT_PERIOD*r];
  end

  always_ff @(posedge clk) begin
    if (hold_valid) issue_slot <= slot_next;
  end

  logic       [1:0] rot_index;
  logic             issue_second;
  perm_t            rot_perm;
  chol_beat_t       issue_beat;
  logic             issue_valid;

  always_comb begin
    rot_index    = '0;
    issue_second = 1'b0;
    for (int n = 0; n < int'(ISSUE_BEATS); n++) begin
      if (issue_age[n]) begin
        rot_index    = 2'(n / ROT_PERIOD);
        issue_second = n % ROT_PERIOD != 0;
      end
    end
  end

  assign rot_perm    = hold_perm[rot_index];
  assign issue_valid = |issue_rot;

  // P_r at 48 fraction bits, conjugated where the layer order runs against P's upper triangle
  function automatic acc_cplx_t permuted_entry(
      input p_comp_t [LAYERS-1:0] diag, input p_cplx_t [OFF_PAIRS-1:0] off,
      input logic [LAYER_IDX_W-1:0] a, input logic [LAYER_IDX_W-1:0] b);
    acc_cplx_t value;
    p_cplx_t   entry;
    if (a == b) begin
      value.re = acc_t'(diag[a]) <<< (ACC_FRAC - P_FRAC);
      value.im = '0;
    end else begin
      // Pairs by case, so the pair index never leaves the six entries
      unique case ({
        a < b ? a : b, a < b ? b : a
      })
        4'b0001: entry = off[0];
        4'b0010: entry = off[1];
        4'b0011: entry = off[2];
        4'b0110: entry = off[3];
        4'b0111: entry = off[4];
        default: entry = off[5];
      endcase
      if (a > b) entry.im = -entry.im;
      value.re = acc_t'(entry.re) <<< (ACC_FRAC - P_FRAC);
      value.im = acc_t'(entry.im) <<< (ACC_FRAC - P_FRAC);
    end
    return value;
  endfunction

  chol_beat_t                                   issue_next;
  acc_cplx_t  [ OFF_PAIRS-1:0]                  issue_entry;
  logic       [DIAG_LANES-1:0][LAYER_IDX_W-1:0] diag_stream;

  always_comb begin
    issue_next = '0;
    for (int j = 0; j < int'(LAYERS); j++) begin
      issue_next.used[j] = hold_used[rot_perm[j]];
      for (int k = j + 1; k < int'(LAYERS); k++) begin
        issue_entry[pair_index(j, k)] =
            permuted_entry(hold_diag, hold_off, rot_perm[j], rot_perm[k]);
        issue_next.acc_off[pair_index(j, k)] = issue_second ? issue_entry[pair_index(j, k)].im :
            issue_entry[pair_index(j, k)].re;
      end
    end
    for (int i = 0; i < int'(DIAG_LANES); i++) begin
      diag_stream[i]         = issue_second ? rot_perm[BEATS*i+1] : rot_perm[BEATS*i];
      issue_next.acc_diag[i] = acc_t'(hold_diag[diag_stream[i]]) <<< (ACC_FRAC - P_FRAC);
    end
    issue_next.lambda_d = hold_lambda_d;
    issue_next.second   = issue_second;
  end

  always_ff @(posedge clk) issue_beat <= issue_next;

  // Rotation tag: layer order, index, slot and whether the rotation is used
  localparam int unsigned TAG_W = $bits(perm_t) + 2 + SLOT_W + 1;

  logic [ TAG_W-1:0] issue_tag;

  logic [SLOT_W-1:0] rot_slot;

  assign rot_slot = issue_rot[0] ? slot_next : issue_slot;

  always_ff @(posedge clk) begin
    issue_tag <= {rot_perm, rot_index, rot_slot, STREAM_CNT_W'(rot_index) < hold_rotations};
  end

  // FACTORIZATION
  chol_beat_t [LAYERS:0] layer_beat;

  assign layer_beat[0] = issue_beat;

  for (genvar j = 0; j < LAYERS; j++) begin : g_layer
    gmd_perm_chol_layer #(
        .J(j)
    ) u_layer (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_beat (layer_beat[j]),
        .out_beat(layer_beat[j+1])
    );
  end

  // BEAT JOIN
  // The first beat waits one cycle, and the rows are whole while the second beat leaves.
  chol_beat_t last_first;
  chol_beat_t last_second;
  chol_rows_t joined;
  logic       joined_ill;

  always_ff @(posedge clk) last_first <= layer_beat[LAYERS];

  assign last_second = layer_beat[LAYERS];

  always_comb begin
    for (int k = 0; k < int'(LAYERS); k++) begin
      if (diag_beat(k) == 0) joined.r_diag[k] = last_first.r_diag[diag_lane(k)];
      else joined.r_diag[k] = last_second.r_diag[diag_lane(k)];
    end
    for (int m = 0; m < int'(OFF_PAIRS); m++) begin
      joined.r_off[m].re = last_first.r_off[m];
      joined.r_off[m].im = last_second.r_off[m];
    end
  end

  assign joined_ill = last_first.ill || last_second.ill;

  // The sums, controls and beat flag end with the last layer.
  logic unused_last;

  assign unused_last = ^{last_first.acc_diag, last_first.acc_off, last_first.used,
                         last_first.lambda_d, last_first.second,
                         last_second.acc_diag, last_second.acc_off, last_second.used,
                         last_second.lambda_d, last_second.second};

  // STORED MANTISSAS
  logic signed [  R_EXP_W-1:0]                 exp_r_exp;
  logic        [   LAYERS-1:0][  R_MANT_W-1:0] exp_r_diag;
  logic        [OFF_PAIRS-1:0][2*R_MANT_W-1:0] exp_r_off;
  logic                                        exp_ill;

  gmd_perm_chol_exp u_exp (
      .clk    (clk),
      .in_rows(joined),
      .r_exp  (exp_r_exp),
      .r_diag (exp_r_diag),
      .r_off  (exp_r_off)
  );

  gmd_ldl_delay #(
      .W    (1),
      .DEPTH(EXP_LATENCY)
  ) u_ill_wait (
      .clk     (clk),
      .in_data (joined_ill),
      .out_data(exp_ill)
  );

  rot_state_t exp_factor;
  rot_state_t out_factor;
  logic       out_ill;

  assign exp_factor.r_off  = exp_r_off;
  assign exp_factor.r_diag = exp_r_diag;
  assign exp_factor.r_exp  = exp_r_exp;
  assign exp_factor.perm   = '0;

  gmd_ldl_delay #(
      .W    ($bits(rot_state_t) + 1),
      .DEPTH(PAD)
  ) u_pad (
      .clk     (clk),
      .in_data ({exp_factor, exp_ill}),
      .out_data({out_factor, out_ill})
  );

  // TAG AND VALID PIPELINE
  logic  [TAG_DEPTH:1] valid_age;
  logic  [  TAG_W-1:0] out_tag;
  perm_t               out_perm;
  logic  [        1:0] out_rot;
  logic  [ SLOT_W-1:0] out_slot;
  logic                out_used;

  logic                issue_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) issue_valid_q <= 1'b0;
    else issue_valid_q <= issue_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_age <= '0;
    else valid_age <= {valid_age[TAG_DEPTH-1:1], issue_valid_q};
  end

  gmd_ldl_delay #(
      .W    (TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_wait (
      .clk     (clk),
      .in_data (issue_tag),
      .out_data(out_tag)
  );

  assign {out_perm, out_rot, out_slot, out_used} = out_tag;

  // OUTPUT
  logic ill_so_far;
  logic ill_now;

  assign ill_now = (out_rot != 2'd0 && ill_so_far) || (out_used && out_ill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chol.valid <= 1'b0;
    end else begin
      chol.valid <= valid_age[TAG_DEPTH];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_age[TAG_DEPTH]) ill_so_far <= ill_now;
    chol.rot        <= out_rot;
    chol.sc         <= slot_sc[out_slot];
    chol.lambda_d   <= slot_lambda_d[out_slot];
    chol.lambda_inv <= slot_lambda_inv[out_slot];
    chol.ill        <= ill_now || slot_ill[out_slot];
    if (out_used) begin
      chol.factor      <= out_factor;
      chol.factor.perm <= out_perm;
    end else begin
      chol.factor <= '0;
    end
  end

endmodule
