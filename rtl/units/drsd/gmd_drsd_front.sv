// DRSD front end with state unpacking, matched filter and the rotations of each vector.
module gmd_drsd_front
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8
) (
    input logic          clk,
    input logic          rst_n,
          gmd_det_if.dst det,
          gmd_rot_if.src rot
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned ROW_HW_EXP = 32 * NUM_RX;  // within a row block
  localparam int unsigned SC_LSB = sc_fields_base(NUM_RX);
  localparam int unsigned LAMBDA_LSB = SC_LSB + EXP_W;
  localparam int unsigned LAMBDA_INV_LSB = LAMBDA_LSB + P_W;
  localparam int unsigned ILL_BIT = LAMBDA_INV_LSB + UFLOAT_W;

  // Stages counted from the first register after the rotation select
  localparam int unsigned B_STAGE = 9;  // the vector's b is complete
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned ROT_STAGE = RECIP_LATENCY + 1;  // substitution input, 1 / r_ii ready
  localparam int unsigned B_DELAY = ROT_STAGE - B_STAGE - 1;
  localparam int unsigned ROT_LATENCY = LAYERS * 5 - 2;
  localparam int unsigned OUT_STAGE = ROT_STAGE + ROT_LATENCY;
  localparam int unsigned PRIOR_READ = OUT_STAGE - 2;  // ring address of the rotation's vector
  localparam int unsigned SCALE_STAGE = OUT_STAGE - 2;  // R_ls of the rotation's scale

  // 16 vectors span at least 64 cycles, more than a rotation spends in the pipeline.
  localparam int unsigned PRIOR_DEPTH = 16;
  localparam int unsigned PRIOR_ADDR_W = $clog2(PRIOR_DEPTH);
  localparam int unsigned LAMBDA_HALF = P_W / 2;
  localparam int unsigned PAIR_SPAN = PAIR_SLICES * (PAIR_ROTATIONS - 1) + 1;

  localparam int signed R_SHIFT_OFFSET = DET_FRAC - (R_MANT_W - 1);
  localparam int signed SUB_SHIFT_OFFSET = SUB_FRAC - (R_MANT_W - 1);
  localparam int unsigned R_WIDE_W = R_MANT_W + 1 + 40;
  localparam int unsigned BETA_W = $clog2(R_MANT_W + 1);
  localparam coef_t COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam coef_t COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam sub_r_t SUB_R_MAX = {1'b0, {(SUB_R_W - 1) {1'b1}}};
  localparam sub_r_t SUB_R_MIN = {1'b1, {(SUB_R_W - 1) {1'b0}}};

  if (ROT_STAGE < B_STAGE + 1 || OUT_STAGE + 3 != DET_FRONT_LATENCY) begin : g_stage_check
    $error("gmd_drsd_front: stage counts do not match DET_FRONT_LATENCY");
  end

  typedef struct packed {
    rot_state_t [ROTATIONS-1:0] rots;
    logic [P_W-1:0]             lambda;
    ufloat_t                    lambda_inv;
    logic                       ill;
    vec_tag_t                   tag;
    logic [PRIOR_ADDR_W-1:0]    prior_slot;
  } vec_t;

  typedef struct packed {
    logic [1:0]                         rot;
    logic                               last_rot;
    logic [LAYERS-1:0]                  layer_used;
    logic [LAYERS-1:0][QAM_W-1:0]       layer_qam;
    logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm;
    coef_t [LAYERS-1:0]                 r_diag;
    coef_cplx_t [OFF_PAIRS-1:0]         r_off;
    sub_r_cplx_t [OFF_PAIRS-1:0]        r_sub;
    logic [P_W-1:0]                     lambda;
    ufloat_t                            lambda_inv;
    logic                               ill;
    vec_tag_t                           tag;
    logic [PRIOR_ADDR_W-1:0]            prior_slot;
  } side_t;

  // Factor entry mant x 2^(r_exp + offset), rounded half up
  function automatic logic signed [R_WIDE_W-1:0] align_r(input logic signed [R_MANT_W:0] mant,
                                                         input logic signed [R_EXP_W-1:0] r_exp,
                                                         input int offset);
    logic signed [R_WIDE_W-1:0] wide;
    int shift;
    shift = int'(r_exp) + offset;
    wide  = R_WIDE_W'(mant);
    if (shift >= 0) wide = wide <<< shift;
    else wide = (wide + (R_WIDE_W'(1) <<< (-shift - 1))) >>> (-shift);
    return wide;
  endfunction

  // The same entry on the detection grid and on the substitution's finer grid, saturated
  function automatic coef_t scale_r(input logic signed [R_MANT_W:0] mant,
                                    input logic signed [R_EXP_W-1:0] r_exp);
    logic signed [R_WIDE_W-1:0] wide;
    wide = align_r(mant, r_exp, R_SHIFT_OFFSET);
    if (wide > R_WIDE_W'(COEF_MAX)) return COEF_MAX;
    if (wide < R_WIDE_W'(COEF_MIN)) return COEF_MIN;
    return wide[COEF_W-1:0];
  endfunction

  function automatic sub_r_t scale_sub(input logic signed [R_MANT_W:0] mant,
                                       input logic signed [R_EXP_W-1:0] r_exp);
    logic signed [R_WIDE_W-1:0] wide;
    wide = align_r(mant, r_exp, SUB_SHIFT_OFFSET);
    if (wide > R_WIDE_W'(SUB_R_MAX)) return SUB_R_MAX;
    if (wide < R_WIDE_W'(SUB_R_MIN)) return SUB_R_MIN;
    return wide[SUB_R_W-1:0];
  endfunction

  function automatic logic [BETA_W-1:0] bitlen(input logic [R_MANT_W-1:0] value);
    logic [BETA_W-1:0] length;
    length = '0;
    for (int b = 0; b < int'(R_MANT_W); b++) begin
      if (value[b]) length = BETA_W'(b + 1);
    end
    return length;
  endfunction

  logic [WORD_W-1:0] word0_q;
  logic [2*WORD_W-1:0] full_state;
  vec_t vec_q;
  logic [ROTATIONS-1:0] seq_q;
  logic [PAIR_SPAN-1:0] pair_seq_q;
  logic [1:0] entry_rot;
  logic entry_live;
  logic entry_pair;
  logic [STREAM_CNT_W-1:0] entry_count;  // rotations of the vector
  rot_state_t entry_state;
  side_t entry;

  // Fields that are no longer needed downstream are dropped by synthesis.
  // verilator lint_off UNUSEDSIGNAL
  side_t side_q[0:OUT_STAGE];
  // verilator lint_on UNUSEDSIGNAL
  logic [OUT_STAGE:0] valid_q;

  logic [LAYERS-1:0][NUM_RX-1:0][CPLX_W-1:0] mf_rows;
  logic [LAYERS-1:0][HW_EXP_W-1:0] mf_hw_exp;
  logic mf_valid;
  logic [LAYER_IDX_W-1:0] mf_stream;
  sub_cplx_t mf_b;
  sub_cplx_t [LAYERS-2:0] b_early_q;
  sub_cplx_t [LAYERS-1:0] b_q;
  sub_cplx_t [LAYERS-1:0] b_layer_q;
  sub_cplx_t [LAYERS-1:0] b_rot;
  rinv_t [LAYERS-1:0] r_inv_q;

  z_cplx_t [LAYERS-1:0] rot_z;
  coef_t [LAYERS-1:0] rot_g;
  coef_t [LAYERS-1:0] rot_s;
  coef_cplx_t [OFF_PAIRS-1:0] rot_rho;
  logic [LAYERS-1:0][MU_W-1:0] rot_mu;

  slot_prior_t [ROTATIONS-1:0] prior_in;
  slot_prior_t [ROTATIONS-1:0] prior_vec;
  slot_prior_t [ROTATIONS-1:0] prior_ring[PRIOR_DEPTH];
  logic [PRIOR_ADDR_W-1:0] prior_waddr;
  slot_prior_t [LAYERS-1:0] rot_prior;
  logic [R_LS_W-1:0] r_ls_q;
  logic [LAMBDA_HALF+R_LS_W-1:0] scale_lo_q;
  logic [LAMBDA_HALF+R_LS_W-1:0] scale_hi_q;
  logic [F_W-1:0] rot_scale;

  // STATE WORDS
  always_ff @(posedge clk) begin
    if (det.valid && !det.half) word0_q <= det.state;
  end

  assign full_state = {det.state, word0_q};

  always_ff @(posedge clk) begin
    if (det.valid && det.half) begin
      for (int r = 0; r < ROTATIONS; r++) begin
        vec_q.rots[r] <= full_state[rot_block_base(NUM_RX, r)+:ROT_BLOCK_W];
      end
      vec_q.lambda     <= full_state[LAMBDA_LSB+:P_W];
      vec_q.lambda_inv <= full_state[LAMBDA_INV_LSB+:UFLOAT_W];
      vec_q.ill        <= full_state[ILL_BIT];
      vec_q.tag        <= det.tag;
      vec_q.prior_slot <= prior_waddr;
    end
  end

  // PRIOR RING
  // The vector's priors wait in a ring by vector rather than by cycle, which keeps the ring at
  // 3,072 bits of flops. Only streams 0 to 3 and slots 0 to 5 can reach a DRSD record.
  always_comb begin
    for (int k = 0; k < ROTATIONS; k++) begin
      for (int j = 0; j < PRIOR_SLOTS; j++) prior_in[k][j] = det.prior[k][j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prior_waddr <= '0;
    else if (det.valid && det.half) prior_waddr <= prior_waddr + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (det.valid && det.half) prior_ring[prior_waddr] <= prior_in;
    prior_vec <= prior_ring[side_q[PRIOR_READ].prior_slot];
  end

  // MATCHED FILTER
  always_comb begin
    for (int k = 0; k < LAYERS; k++) begin
      for (int j = 0; j < NUM_RX; j++) begin
        mf_rows[k][j] = det.state[row_block_base(NUM_RX, k)+CPLX_W*j+:CPLX_W];
      end
      mf_hw_exp[k] = det.state[row_block_base(NUM_RX, k)+ROW_HW_EXP+:HW_EXP_W];
    end
  end

  gmd_drsd_front_mf #(
      .NUM_RX(NUM_RX)
  ) u_mf (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_start      (det.valid && !det.half),
      .in_second     (det.valid && det.half),
      .in_rows       (mf_rows),
      .in_hw_exp     (mf_hw_exp),
      .in_y          (det.y),
      .in_e          (full_state[SC_LSB+:EXP_W]),
      .in_num_streams(det.tag.num_streams),
      .out_valid     (mf_valid),
      .out_stream    (mf_stream),
      .out_b         (mf_b)
  );

  // The vector's b is held for its four rotations while the next vector's streams arrive.
  always_ff @(posedge clk) begin
    for (int k = 0; k < LAYERS - 1; k++) begin
      if (mf_valid && mf_stream == LAYER_IDX_W'(k)) b_early_q[k] <= mf_b;
    end
    if (mf_valid && mf_stream == LAYER_IDX_W'(LAYERS - 1)) b_q <= {mf_b, b_early_q};
  end

  // ROTATION SEQUENCE
  // Pair rotation r is selected PAIR_SLICES r cycles after half 1. vec_q and b_q still hold the
  // vector then, because pair vectors come at most once every 8 cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q      <= '0;
      pair_seq_q <= '0;
    end else begin
      seq_q      <= {seq_q[ROTATIONS-2:0], det.valid && det.half && !det.tag.pair};
      pair_seq_q <= {pair_seq_q[PAIR_SPAN-2:0], det.valid && det.half && det.tag.pair};
    end
  end

  always_comb begin
    entry_rot  = '0;
    entry_live = 1'b0;
    entry_pair = 1'b0;
    for (int r = 0; r < ROTATIONS; r++) begin
      if (seq_q[r]) begin
        entry_rot  = 2'(r);
        entry_live = 1'b1;
      end
    end
    for (int r = 0; r < PAIR_ROTATIONS; r++) begin
      if (pair_seq_q[PAIR_SLICES*r]) begin
        entry_rot  = 2'(r);
        entry_live = 1'b1;
        entry_pair = 1'b1;
      end
    end

    entry_count      = rotations_made(entry_pair, vec_q.tag.num_streams);

    entry_state      = vec_q.rots[entry_rot];

    entry.rot        = entry_rot;
    entry.last_rot   = {2'b00, entry_rot} == entry_count - 1'b1;
    entry.perm       = entry_state.perm;
    entry.lambda     = vec_q.lambda;
    entry.lambda_inv = vec_q.lambda_inv;
    entry.ill        = vec_q.ill;
    entry.tag        = vec_q.tag;
    entry.prior_slot = vec_q.prior_slot;
    for (int i = 0; i < LAYERS; i++) begin
      entry.layer_used[i] = {2'b00, entry_state.perm[i]} < vec_q.tag.num_streams;
      entry.layer_qam[i]  = entry.layer_used[i] ? vec_q.tag.qam[entry_state.perm[i]] : '0;
      entry.r_diag[i]     = scale_r($signed({1'b0, entry_state.r_diag[i]}), entry_state.r_exp);
    end
    for (int m = 0; m < OFF_PAIRS; m++) begin
      entry.r_off[m].re = scale_r(
        $signed(
            {entry_state.r_off[m][R_MANT_W-1], entry_state.r_off[m][R_MANT_W-1:0]}
        ),
        entry_state.r_exp
      );
      entry.r_off[m].im = scale_r(
        $signed(
            {entry_state.r_off[m][2*R_MANT_W-1], entry_state.r_off[m][2*R_MANT_W-1:R_MANT_W]}
        ),
        entry_state.r_exp
      );
      entry.r_sub[m].re = scale_sub(
        $signed(
            {entry_state.r_off[m][R_MANT_W-1], entry_state.r_off[m][R_MANT_W-1:0]}
        ),
        entry_state.r_exp
      );
      entry.r_sub[m].im = scale_sub(
        $signed(
            {entry_state.r_off[m][2*R_MANT_W-1], entry_state.r_off[m][2*R_MANT_W-1:R_MANT_W]}
        ),
        entry_state.r_exp
      );
    end
  end

  // RECIPROCALS OF THE DIAGONAL
  // 1 / r_ii comes from the stored r_ii by the inverter's Newton-Raphson reciprocal. A mantissa
  // that is a power of two skips it, because the reciprocal of exactly 0.5 saturates.
  for (genvar i = 0; i < LAYERS; i++) begin : g_recip
    logic        [    BETA_W-1:0] beta;
    logic        [  R_MANT_W-1:0] norm;
    logic        [  R_MANT_W-1:0] recip_x;
    logic signed [RINV_EXP_W-1:0] recip_exp;
    logic        [           1:0] recip_kind;  // {zero, power of two}
    logic signed [RINV_EXP_W-1:0] done_exp;
    logic        [           1:0] done_kind;
    logic        [    RINV_W-1:0] recip_y;

    assign beta = bitlen(entry_state.r_diag[i]);
    assign norm = entry_state.r_diag[i] << (BETA_W'(R_MANT_W) - beta);

    always_ff @(posedge clk) begin
      recip_x    <= norm;
      recip_kind <= {beta == '0, norm == R_MANT_W'(1) << (R_MANT_W - 1)};
      if (norm == R_MANT_W'(1) << (R_MANT_W - 1)) begin
        recip_exp <= RINV_EXP_W'(RINV_W) - RINV_EXP_W'(beta) - RINV_EXP_W'(entry_state.r_exp);
      end else begin
        recip_exp <= RINV_EXP_W'(RINV_W - 1) - RINV_EXP_W'(beta) - RINV_EXP_W'(entry_state.r_exp);
      end
    end

    gmd_recip #(
        .IN_W (R_MANT_W),
        .OUT_W(RINV_W)
    ) u_recip (
        .clk  (clk),
        .in_x (recip_x),
        .out_y(recip_y)
    );

    gmd_ldl_delay #(
        .W    (RINV_EXP_W + 2),
        .DEPTH(RECIP_LATENCY)
    ) u_exp_wait (
        .clk     (clk),
        .in_data ({recip_exp, recip_kind}),
        .out_data({done_exp, done_kind})
    );

    always_ff @(posedge clk) begin
      r_inv_q[i].exp <= done_exp;
      if (done_kind[1]) r_inv_q[i].mant <= '1;
      else if (done_kind[0]) r_inv_q[i].mant <= RINV_W'(1) << (RINV_W - 1);
      else r_inv_q[i].mant <= recip_y;
    end
  end

  // Slots of rotations the vector does not make stay idle.
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[OUT_STAGE-1:0], entry_live && {2'b00, entry_rot} < entry_count};
  end

  always_ff @(posedge clk) side_q[0] <= entry;

  for (genvar stage = 1; stage <= OUT_STAGE; stage++) begin : g_side
    always_ff @(posedge clk) side_q[stage] <= side_q[stage-1];
  end

  // LAYER ORDER
  // b waits for the reciprocals, which take longer than the matched filter.
  always_ff @(posedge clk) begin
    for (int i = 0; i < LAYERS; i++) b_layer_q[i] <= b_q[side_q[B_STAGE].perm[i]];
  end

  gmd_ldl_delay #(
      .W    ($bits(b_layer_q)),
      .DEPTH(B_DELAY)
  ) u_b_wait (
      .clk     (clk),
      .in_data (b_layer_q),
      .out_data(b_rot)
  );

  // SUBSTITUTION AND COEFFICIENTS
  gmd_drsd_front_rot u_rot (
      .clk         (clk),
      .in_b        (b_rot),
      .in_r_diag   (side_q[ROT_STAGE].r_diag),
      .in_r_off    (side_q[ROT_STAGE].r_off),
      .in_r_sub    (side_q[ROT_STAGE].r_sub),
      .in_r_inv    (r_inv_q),
      .in_lambda   (side_q[ROT_STAGE].lambda),
      .in_layer_qam(side_q[ROT_STAGE].layer_qam),
      .out_z       (rot_z),
      .out_g       (rot_g),
      .out_s       (rot_s),
      .out_rho     (rot_rho),
      .out_mu      (rot_mu)
  );

  // PRIORS IN LAYER ORDER
  always_ff @(posedge clk) begin
    for (int i = 0; i < LAYERS; i++) begin
      rot_prior[i] <= side_q[OUT_STAGE-1].layer_used[i] ? prior_vec[side_q[OUT_STAGE-1].perm[i]] : '0;
    end
  end

  // PRIOR SCALE
  // f = lambda_D R_ls, with the 38 x 23 product split into two halves of lambda_D.
  always_ff @(posedge clk) begin
    r_ls_q     <= R_LS_TABLE[side_q[SCALE_STAGE-1].tag.llr_scale];
    scale_lo_q <= side_q[SCALE_STAGE].lambda[LAMBDA_HALF-1:0] * r_ls_q;
    scale_hi_q <= side_q[SCALE_STAGE].lambda[P_W-1:LAMBDA_HALF] * r_ls_q;
    rot_scale  <= F_W'(scale_lo_q) + (F_W'(scale_hi_q) << LAMBDA_HALF);
  end

  // OUTPUT
  assign rot.valid           = valid_q[OUT_STAGE];
  assign rot.tag             = side_q[OUT_STAGE].tag;
  assign rot.rot.perm        = side_q[OUT_STAGE].perm;
  assign rot.rot.rot         = side_q[OUT_STAGE].rot;
  assign rot.rot.last_rot    = side_q[OUT_STAGE].last_rot;
  assign rot.rot.layer_used  = side_q[OUT_STAGE].layer_used;
  assign rot.rot.layer_qam   = side_q[OUT_STAGE].layer_qam;
  assign rot.rot.z           = rot_z;
  assign rot.rot.g           = rot_g;
  assign rot.rot.s           = rot_s;
  assign rot.rot.rho         = rot_rho;
  assign rot.rot.mu          = rot_mu;
  assign rot.rot.lambda_inv  = side_q[OUT_STAGE].lambda_inv;
  assign rot.rot.ill         = side_q[OUT_STAGE].ill;
  assign rot.rot.prior       = rot_prior;
  assign rot.rot.prior_scale = rot_scale;

endmodule
