// Pair candidates of a DRSD pair rotation, sent as four slices of up to 18 pairs.
module gmd_cand_pair
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  rot_t                     in_rot,
    input  vec_tag_t                 in_tag,
    output logic                     out_valid,
    output logic     [  SLICE_W-1:0] out_slice,
    output logic                     out_last_slice,
    output rot_t                     out_rot,
    output vec_tag_t                 out_tag,
    output logic     [MAX_CANDS-1:0] out_cand_valid,
    output point_t   [MAX_CANDS-1:0] out_cand_b,      // layer 3
    output point_t   [MAX_CANDS-1:0] out_cand_a       // layer 2
);

  localparam int unsigned ESTIMATE_W = Z_W + 2;  // z_2 - rho_23 x_b, exact
  localparam int unsigned RHO_MULT_W = COEF_W + 3;  // up to 7 rho
  localparam int unsigned ENGINES = 3;
  localparam int unsigned COUNTERS = 3;
  localparam int unsigned ESTIMATES = PAIR_COND_EST;
  localparam int unsigned NEAR_LATENCY = 5;
  localparam int unsigned LIST_SLOTS = PAIR_SLICES * MAX_CANDS;
  localparam int unsigned POS_W = 7;
  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = 3;
  localparam int unsigned SOFT_B = LAYERS - 1;
  localparam int unsigned SOFT_A = LAYERS - 2;

  // Cycles after the rotation on in_rot
  localparam int unsigned HOLD = NEAR_LATENCY + 1;  // base points and counter points of b
  localparam int unsigned ESTIMATE = HOLD + 2;  // conditional estimates of phase 0
  localparam int unsigned RESULT = ESTIMATE + NEAR_LATENCY;  // eight nearest of a, phase 0
  localparam int unsigned COUNTER_A = RESULT + PAIR_SLICES - 1;  // counter points of a in
  localparam int unsigned ASSEMBLE = COUNTER_A + 1;
  localparam int unsigned LAST = ASSEMBLE + PAIR_SLICES;

  if (PAIR_BASE * PAIR_BASE + 2 * COUNTERS != MAX_PAIR_CANDS || MAX_PAIR_CANDS > LIST_SLOTS)
  begin : g_size_check
    $error("gmd_cand_pair: the pair set does not fit the rotation's lane slots");
  end

  if (ASSEMBLE + 1 != CAND_PAIR_LATENCY) begin : g_latency_check
    $error("gmd_cand_pair: the schedule does not match CAND_PAIR_LATENCY");
  end

  typedef struct packed {
    z_cplx_t          z;
    coef_t            g;
    logic [QAM_W-1:0] code;
  } stream_a_t;

  typedef struct packed {
    logic [QAM_W-1:0] code_a;
    logic             counter_hyp;
  } rot_code_t;

  typedef struct packed {
    logic [PAIR_BASE-1:0] valid;
    point_t [PAIR_BASE-1:0] point;  // nearest first
    logic [COUNTERS-1:0] counter_valid;
    point_t [COUNTERS-1:0] counter;
  } base_b_t;

  typedef logic [PAIR_SLICES-1:0][RHO_MULT_W-1:0] rho_mult_t;  // rho times 1, 3, 5 and 7

  typedef struct packed {
    rho_mult_t im;
    rho_mult_t re;
  } rho_cplx_mult_t;

  // VALID PIPELINE
  logic [LAST:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LAST-1:1], in_valid};
  end

  // ROTATION RING
  // At most six pair rotations are in flight, because they come at most once every 4 cycles.
  // Their rotations and tags wait in a ring of 8 words on a two-port RAM, because even that ring
  // passes the flop limit. The word read in the cycle before slice 0 stays on the RAM output
  // until the next read.
  typedef struct packed {
    rot_t     rot;
    vec_tag_t tag;
  } ring_word_t;

  ring_word_t              ring_in;
  ring_word_t              ring_out;
  logic       [RING_W-1:0] write_ptr;
  logic       [RING_W-1:0] read_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (in_valid) write_ptr <= write_ptr + 1'b1;
      if (valid_q[ASSEMBLE]) read_ptr <= read_ptr + 1'b1;
    end
  end

  assign ring_in = '{rot: in_rot, tag: in_tag};

  gmd_ram_1r1w #(
      .WIDTH($bits(ring_word_t)),
      .DEPTH(RING)
  ) u_ring (
      .clk  (clk),
      .we   (in_valid),
      .waddr(write_ptr),
      .wdata(ring_in),
      .re   (valid_q[ASSEMBLE]),
      .raddr(read_ptr),
      .rdata(ring_out)
  );

  // STREAM FIELDS
  stream_a_t stream_a_q[1:HOLD+PAIR_SLICES-1];
  coef_cplx_t rho_q[1:HOLD-1];
  rot_code_t rot_code_q[1:ASSEMBLE];

  always_ff @(posedge clk) begin
    stream_a_q[1].z           <= in_rot.z[SOFT_A];
    stream_a_q[1].g           <= in_rot.g[SOFT_A];
    rho_q[1]                  <= in_rot.rho[pair_index(SOFT_A, SOFT_B)];
    stream_a_q[1].code        <= in_rot.layer_qam[SOFT_A];
    rot_code_q[1].code_a      <= in_rot.layer_qam[SOFT_A];
    rot_code_q[1].counter_hyp <= in_tag.counter_hyp;
  end

  for (genvar stage = 2; stage <= HOLD + PAIR_SLICES - 1; stage++) begin : g_stream_a
    always_ff @(posedge clk) stream_a_q[stage] <= stream_a_q[stage-1];
  end

  for (genvar stage = 2; stage <= HOLD - 1; stage++) begin : g_rho
    always_ff @(posedge clk) rho_q[stage] <= rho_q[stage-1];
  end

  for (genvar stage = 2; stage <= ASSEMBLE; stage++) begin : g_rot_code
    always_ff @(posedge clk) rot_code_q[stage] <= rot_code_q[stage-1];
  end

  // EIGHT NEAREST OF b
  logic [PAIR_BASE-1:0] near_b_valid;
  point_t [PAIR_BASE-1:0] near_b_point;
  logic [7:0][2:0] near_b_order_i;
  logic [7:0][2:0] near_b_order_q;
  logic [7:0] near_b_used_i;
  logic [7:0] near_b_used_q;
  logic [QAM_W-1:0] code_b_q[1:NEAR_LATENCY];
  logic counter_hyp_b_q[1:NEAR_LATENCY];

  gmd_cand_pair_near #(
      .IN_W(ESTIMATE_W)
  ) u_near_b (
      .clk        (clk),
      .in_z_i     (ESTIMATE_W'(in_rot.z[SOFT_B].re)),
      .in_z_q     (ESTIMATE_W'(in_rot.z[SOFT_B].im)),
      .in_g       (in_rot.g[SOFT_B]),
      .in_code    (in_rot.layer_qam[SOFT_B]),
      .out_valid  (near_b_valid),
      .out_point  (near_b_point),
      .out_order_i(near_b_order_i),
      .out_order_q(near_b_order_q),
      .out_used_i (near_b_used_i),
      .out_used_q (near_b_used_q)
  );

  always_ff @(posedge clk) begin
    code_b_q[1]        <= in_rot.layer_qam[SOFT_B];
    counter_hyp_b_q[1] <= in_tag.counter_hyp;
    for (int stage = 2; stage <= NEAR_LATENCY; stage++) begin
      code_b_q[stage]        <= code_b_q[stage-1];
      counter_hyp_b_q[stage] <= counter_hyp_b_q[stage-1];
    end
  end

  // COUNTER POINTS OF b
  logic [COUNTERS-1:0] counter_b_valid;
  point_t [COUNTERS-1:0] counter_b_point;
  logic [PAIR_BASE-1:0] hold_valid_q;
  point_t [PAIR_BASE-1:0] hold_point_q;
  base_b_t base_b_hold;
  base_b_t base_b_q[HOLD+1:ASSEMBLE];

  gmd_cand_pair_counter u_counter_b (
      .clk       (clk),
      .in_enable (counter_hyp_b_q[NEAR_LATENCY]),
      .in_code   (code_b_q[NEAR_LATENCY]),
      .in_order_i(near_b_order_i),
      .in_order_q(near_b_order_q),
      .in_used_i (near_b_used_i),
      .in_used_q (near_b_used_q),
      .out_valid (counter_b_valid),
      .out_point (counter_b_point)
  );

  always_ff @(posedge clk) begin
    hold_valid_q <= near_b_valid;
    hold_point_q <= near_b_point;
  end

  assign base_b_hold = '{
          valid: hold_valid_q,
          point: hold_point_q,
          counter_valid: counter_b_valid,
          counter: counter_b_point
      };

  always_ff @(posedge clk) base_b_q[HOLD+1] <= base_b_hold;

  for (genvar stage = HOLD + 2; stage <= ASSEMBLE; stage++) begin : g_base_b
    always_ff @(posedge clk) base_b_q[stage] <= base_b_q[stage-1];
  end

  // MULTIPLES OF rho_23
  rho_cplx_mult_t rho_mult_q[HOLD:HOLD+PAIR_SLICES-1];

  function automatic rho_mult_t multiples(input coef_t rho);
    logic signed [RHO_MULT_W-1:0] wide;
    rho_mult_t out;
    wide   = RHO_MULT_W'(rho);
    out[0] = wide;
    out[1] = (wide <<< 1) + wide;
    out[2] = (wide <<< 2) + wide;
    out[3] = (wide <<< 3) - wide;
    return out;
  endfunction

  always_ff @(posedge clk) begin
    rho_mult_q[HOLD].re <= multiples(rho_q[HOLD-1].re);
    rho_mult_q[HOLD].im <= multiples(rho_q[HOLD-1].im);
  end

  for (genvar stage = HOLD + 1; stage <= HOLD + PAIR_SLICES - 1; stage++) begin : g_rho_mult
    always_ff @(posedge clk) rho_mult_q[stage] <= rho_mult_q[stage-1];
  end

  // CONDITIONAL ESTIMATES
  // Estimates 0 to 7 belong to the base points of b and 8 to 10 to its counter points. Phase c
  // sends estimates 3c to 3c + 2 to the three engines.
  point_t [ENGINES-1:0] est_point;
  rho_cplx_mult_t est_rho;
  stream_a_t est_stream;
  logic signed [ESTIMATE_W-1:0] est_i[ENGINES];
  logic signed [ESTIMATE_W-1:0] est_q[ENGINES];
  coef_t est_g;
  logic [QAM_W-1:0] est_code;

  always_comb begin
    point_t [PAIR_BASE-1:0] base;
    point_t [ COUNTERS-1:0] counter;
    base       = base_b_hold.point;
    counter    = base_b_hold.counter;
    est_rho    = rho_mult_q[HOLD];
    est_stream = stream_a_q[HOLD];
    for (int phase = 1; phase < PAIR_SLICES; phase++) begin
      if (valid_q[HOLD+phase]) begin
        base       = base_b_q[HOLD+phase].point;
        counter    = base_b_q[HOLD+phase].counter;
        est_rho    = rho_mult_q[HOLD+phase];
        est_stream = stream_a_q[HOLD+phase];
      end
    end
    est_point = '0;
    for (int phase = 0; phase < PAIR_SLICES; phase++) begin
      if (valid_q[HOLD+phase]) begin
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (ENGINES * phase + engine < PAIR_BASE) begin
            est_point[engine] = base[ENGINES*phase+engine];
          end else if (ENGINES * phase + engine < ESTIMATES) begin
            est_point[engine] = counter[ENGINES*phase+engine-PAIR_BASE];
          end
        end
      end
    end
  end

  gmd_cand_pair_est #(
      .ESTIMATE_W(ESTIMATE_W),
      .RHO_MULT_W(RHO_MULT_W),
      .ENGINES   (ENGINES)
  ) u_est (
      .clk      (clk),
      .in_point (est_point),
      .in_rho_re(est_rho.re),
      .in_rho_im(est_rho.im),
      .in_z     (est_stream.z),
      .in_g     (est_stream.g),
      .in_code  (est_stream.code),
      .out_est_i(est_i),
      .out_est_q(est_q),
      .out_g    (est_g),
      .out_code (est_code)
  );

  // EIGHT NEAREST OF a
  logic [ENGINES-1:0][PAIR_BASE-1:0] near_a_valid;
  point_t [ENGINES-1:0][PAIR_BASE-1:0] near_a_point;
  // verilator lint_off UNUSEDSIGNAL
  // Only the first engine's orders are read, for the counter points of a.
  logic [ENGINES-1:0][7:0][2:0] near_a_order_i;
  logic [ENGINES-1:0][7:0][2:0] near_a_order_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [ENGINES-1:0][7:0] near_a_used_i;
  logic [ENGINES-1:0][7:0] near_a_used_q;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_near_a
    gmd_cand_pair_near #(
        .IN_W(ESTIMATE_W)
    ) u_near_a (
        .clk        (clk),
        .in_z_i     (est_i[engine]),
        .in_z_q     (est_q[engine]),
        .in_g       (est_g),
        .in_code    (est_code),
        .out_valid  (near_a_valid[engine]),
        .out_point  (near_a_point[engine]),
        .out_order_i(near_a_order_i[engine]),
        .out_order_q(near_a_order_q[engine]),
        .out_used_i (near_a_used_i[engine]),
        .out_used_q (near_a_used_q[engine])
    );
  end

  // RESULTS
  logic [ESTIMATES-1:0][PAIR_BASE-1:0] result_valid_q;
  point_t [ESTIMATES-1:0][PAIR_BASE-1:0] result_point_q;
  logic [PAIR_BASE-1:0][7:0] result_used_i_q;
  logic [PAIR_BASE-1:0][7:0] result_used_q_q;
  logic [7:0][2:0] first_order_i_q;
  logic [7:0][2:0] first_order_q_q;

  always_ff @(posedge clk) begin
    for (int phase = 0; phase < PAIR_SLICES; phase++) begin
      if (valid_q[RESULT+phase]) begin
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (ENGINES * phase + engine < ESTIMATES) begin
            result_valid_q[ENGINES*phase+engine] <= near_a_valid[engine];
            result_point_q[ENGINES*phase+engine] <= near_a_point[engine];
          end
          if (ENGINES * phase + engine < PAIR_BASE) begin
            result_used_i_q[ENGINES*phase+engine] <= near_a_used_i[engine];
            result_used_q_q[ENGINES*phase+engine] <= near_a_used_q[engine];
          end
        end
      end
    end
    if (valid_q[RESULT]) begin
      first_order_i_q <= near_a_order_i[0];
      first_order_q_q <= near_a_order_q[0];
    end
  end

  // COUNTER POINTS OF a
  // The levels of a over the whole base set decide its constant slots, and the ranking given the
  // nearest point of b names the opposing points.
  logic [7:0] union_i;
  logic [7:0] union_q;
  logic [COUNTERS-1:0] counter_a_valid;
  point_t [COUNTERS-1:0] counter_a_point;

  always_comb begin
    union_i = '0;
    union_q = '0;
    for (int k = 0; k < PAIR_BASE; k++) begin
      if (base_b_q[COUNTER_A].valid[k]) begin
        union_i = union_i | result_used_i_q[k];
        union_q = union_q | result_used_q_q[k];
      end
    end
  end

  gmd_cand_pair_counter u_counter_a (
      .clk       (clk),
      .in_enable (rot_code_q[COUNTER_A].counter_hyp),
      .in_code   (rot_code_q[COUNTER_A].code_a),
      .in_order_i(first_order_i_q),
      .in_order_q(first_order_q_q),
      .in_used_i (union_i),
      .in_used_q (union_q),
      .out_valid (counter_a_valid),
      .out_point (counter_a_point)
  );

  // PAIR LIST
  // Base pair (k, j) takes position k A + j with A = min(8, M_a), and the counter pairs of b and
  // then of a follow the base set.
  logic [LIST_SLOTS-1:0] flat_valid;
  point_t [LIST_SLOTS-1:0] flat_b;
  point_t [LIST_SLOTS-1:0] flat_a;
  logic [PAIR_SLICES-1:0][MAX_CANDS-1:0] list_valid_q;
  point_t [PAIR_SLICES-1:0][MAX_CANDS-1:0] list_b_q;
  point_t [PAIR_SLICES-1:0][MAX_CANDS-1:0] list_a_q;

  always_comb begin
    logic [POS_W-1:0] base_count;
    logic [POS_W-1:0] next;
    logic             a_full;
    a_full     = rot_code_q[ASSEMBLE].code_a != QAM_4;
    base_count = '0;
    for (int k = 0; k < PAIR_BASE; k++) begin
      base_count = base_count + POS_W'(base_b_q[ASSEMBLE].valid[k]);
    end
    base_count = a_full ? base_count << 3 : base_count << 2;
    flat_valid = '0;
    flat_b     = '0;
    flat_a     = '0;

    for (int k = 0; k < PAIR_BASE; k++) begin
      for (int j = 0; j < PAIR_BASE; j++) begin
        int position;
        position = a_full ? PAIR_BASE * k + j : (PAIR_BASE / 2) * k + j;
        if (base_b_q[ASSEMBLE].valid[k] && result_valid_q[k][j] && position < LIST_SLOTS) begin
          flat_valid[position] = 1'b1;
          flat_b[position]     = base_b_q[ASSEMBLE].point[k];
          flat_a[position]     = result_point_q[k][j];
        end
      end
    end

    next = base_count;
    for (int i = 0; i < COUNTERS; i++) begin
      if (base_b_q[ASSEMBLE].counter_valid[i]) begin
        flat_valid[next] = 1'b1;
        flat_b[next]     = base_b_q[ASSEMBLE].counter[i];
        flat_a[next]     = result_point_q[PAIR_BASE+i][0];
        next             = next + 1'b1;
      end
    end
    for (int i = 0; i < COUNTERS; i++) begin
      if (counter_a_valid[i]) begin
        flat_valid[next] = 1'b1;
        flat_b[next]     = base_b_q[ASSEMBLE].point[0];
        flat_a[next]     = counter_a_point[i];
        next             = next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ASSEMBLE]) begin
      for (int slice = 0; slice < PAIR_SLICES; slice++) begin
        for (int s = 0; s < MAX_CANDS; s++) begin
          list_valid_q[slice][s] <= flat_valid[MAX_CANDS*slice+s];
          list_b_q[slice][s]     <= flat_b[MAX_CANDS*slice+s];
          list_a_q[slice][s]     <= flat_a[MAX_CANDS*slice+s];
        end
      end
    end else begin
      for (int slice = 0; slice < PAIR_SLICES - 1; slice++) begin
        list_valid_q[slice] <= list_valid_q[slice+1];
        list_b_q[slice]     <= list_b_q[slice+1];
        list_a_q[slice]     <= list_a_q[slice+1];
      end
    end
  end

  // OUTPUT
  always_comb begin
    out_slice = '0;
    for (int slice = 0; slice < PAIR_SLICES; slice++) begin
      if (valid_q[ASSEMBLE+1+slice]) out_slice = SLICE_W'(slice);
    end
  end

  assign out_valid      = |valid_q[LAST:ASSEMBLE+1];
  assign out_last_slice = valid_q[LAST];
  assign out_rot        = ring_out.rot;
  assign out_tag        = ring_out.tag;
  assign out_cand_valid = list_valid_q[0];
  assign out_cand_b     = list_b_q[0];
  assign out_cand_a     = list_a_q[0];

endmodule
