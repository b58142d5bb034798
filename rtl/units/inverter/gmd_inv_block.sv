// Schedule and datapath of the 8x8 block inversion and of G for the large build.
module gmd_inv_block
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_W-1:0] phase,
    // launch from the front end
    input logic launch,
    input cupper_t a_upper,
    input mexp_t a_x,
    input logic [INV_MANT_W-1:0] a_lambda,
    input cmat_t b_mat,
    input mexp_t b_x,
    input cupper_t d_upper,
    input mexp_t d_x,
    input logic [NUM_STREAMS-1:0][P_W-1:0] p_diag,
    input pre_tag_t tag,
    // LDL^H core
    gmd_ldl_if.sched ldl,
    // row delay line
    output logic h_rd_en,
    output logic h_rd_bank,
    output logic [SC_W-1:0] h_rd_sc,
    output logic h_rd_group,
    input logic [DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] h_rows,
    input logic [DIM-1:0][NOISE_W-1:0] h_vars,
    // row normalization
    output logic gn_en,
    output cmat_t [1:0] gn_block,
    output mexp_t [1:0] gn_x,
    output logic [EXP_W-1:0] gn_e,
    output logic [2*DIM-1:0][NOISE_W-1:0] gn_vars,  // antennas 0 to 7
    // post-processing
    output logic post_valid,
    output logic [NUM_STREAMS-1:0][INV_MANT_W-1:0] post_diag_mant,
    output logic [NUM_STREAMS-1:0][INV_EXP_W-1:0] post_diag_exp,
    output logic [NUM_STREAMS-1:0][P_W-1:0] post_diag_p,
    output pre_tag_t post_tag,
    output logic post_ill,
    // coupling unit, held for a period from post_valid
    output cmant_t [pair_count(NUM_STREAMS)-1:0] cpl_pair,
    output mexp_t [pair_count(NUM_STREAMS)-1:0] cpl_pair_x,
    // state word strobe, one cycle before the write
    output logic wr_en,
    output logic wr_word,
    output pre_tag_t wr_tag,
    output logic wr_ill
);

  // OFFSETS FROM THE A REQUEST
  localparam int unsigned L = LDL_LATENCY;
  localparam int unsigned T_X = t_x(L);
  localparam int unsigned T_XB = T_X + MUL_LATENCY;
  localparam int unsigned T_E = T_XB + MUL_LATENCY;
  localparam int unsigned T_E_OUT = T_E + ADD_LATENCY;
  localparam int unsigned T_E_REQ = t_e_req(L);
  localparam int unsigned T_A_RSP = L;
  localparam int unsigned T_E_RSP = T_E_REQ + L;
  localparam int unsigned T_Y = t_y(L);
  localparam int unsigned T_Z = T_Y + MUL_LATENCY;
  localparam int unsigned T_F = T_Z + MUL_LATENCY;
  localparam int unsigned T_F_OUT = T_F + ADD_LATENCY;
  localparam int unsigned T_POST = t_post_block(L);
  localparam int unsigned T_G = t_g_block(L);  // first G product pair
  localparam int unsigned F_STAGES = g_wait_block() + 1;
  localparam int unsigned T_GADD = T_G + MUL_LATENCY;
  localparam int unsigned T_G0_OUT = T_GADD + ADD_LATENCY;
  localparam int unsigned T_WORD = t_mmse_word(L, 1'b1) - 1;
  localparam int unsigned T_DRSD_ROWS = T_WORD - 4;  // antennas 0 to 3, then 4 to 7
  localparam int unsigned STAGES = (T_WORD + 4) / PERIOD + 1;

  localparam int SLOT = int'(PERIOD);

  function automatic logic [PHASE_W-1:0] phase_of(input int offset);
    return PHASE_W'((offset + SLOT) % SLOT);
  endfunction

  function automatic int unsigned lag(input int written, input int used);
    return 1 + (used - 2 - written) / SLOT;
  endfunction

  // PER-SUBCARRIER PIPES
  // Stage k holds the subcarrier whose A request was 8k to 8k + 7 cycles ago.
  logic     [STAGES-1:0] live;
  logic     [STAGES-1:0] ill;
  pre_tag_t              tags  [STAGES];
  logic                  shift;
  logic                  ill_a;
  logic                  ill_e;

  assign shift = (phase == phase_of(-1));
  assign ill_a = ldl.rsp_valid && ldl.rsp_ill && (phase == phase_of(T_A_RSP));
  assign ill_e = ldl.rsp_valid && ldl.rsp_ill && (phase == phase_of(T_E_RSP));

  logic [STAGES-1:0] ill_next;

  always_comb begin
    ill_next = ill;
    ill_next[T_A_RSP/PERIOD] = ill_next[T_A_RSP/PERIOD] | ill_a;
    ill_next[T_E_RSP/PERIOD] = ill_next[T_E_RSP/PERIOD] | ill_e;
  end

  // P's diagonal is read only by the post-processing, so its pipe ends at that stage.
  localparam int unsigned DIAG_STAGES = T_POST / PERIOD + 1;

  logic [NUM_STREAMS-1:0][P_W-1:0] p_diags[DIAG_STAGES];

  gmd_inv_stages #(
      .NUM_STREAMS(NUM_STREAMS),
      .STAGES     (STAGES),
      .DIAG_STAGES(DIAG_STAGES)
  ) u_stages (
      .clk     (clk),
      .rst_n   (rst_n),
      .shift   (shift),
      .launch  (launch),
      .ill_next(ill_next),
      .tag     (tag),
      .p_diag  (p_diag),
      .live    (live),
      .ill     (ill),
      .tags    (tags),
      .p_diags (p_diags)
  );

  function automatic logic due(input logic [PHASE_W-1:0] now, input logic [STAGES-1:0] alive,
                               input int unsigned offset);
    return (now == phase_of(offset)) && alive[offset/PERIOD];
  endfunction

  // MATRIX UNITS
  cmat_t mul_a      [2];
  conj_t mul_a_conj [2];
  mexp_t mul_a_x    [2];
  cmat_t mul_b      [2];
  conj_t mul_b_conj [2];
  mexp_t mul_b_x    [2];
  cmat_t mul_out    [2];
  mexp_t mul_out_x  [2];
  cmat_t add_a;
  conj_t add_a_conj;
  mexp_t add_a_x;
  logic  add_a_neg;
  cmat_t add_b;
  conj_t add_b_conj;
  mexp_t add_b_x;
  logic  add_b_neg;
  cmat_t add_out;
  mexp_t add_out_x;

  for (genvar u = 0; u < 2; u++) begin : g_mul
    gmd_cmat_mul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_a     (mul_a[u]),
        .in_a_conj(mul_a_conj[u]),
        .in_a_x   (mul_a_x[u]),
        .in_b     (mul_b[u]),
        .in_b_conj(mul_b_conj[u]),
        .in_b_x   (mul_b_x[u]),
        .out_mat  (mul_out[u]),
        .out_x    (mul_out_x[u])
    );
  end

  gmd_cmat_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_a     (add_a),
      .in_a_conj(add_a_conj),
      .in_a_x   (add_a_x),
      .in_a_neg (add_a_neg),
      .in_b     (add_b),
      .in_b_conj(add_b_conj),
      .in_b_x   (add_b_x),
      .in_b_neg (add_b_neg),
      .out_mat  (add_out),
      .out_x    (add_out_x)
  );

  // B AND D DELAY
  localparam int unsigned BD_W = $bits(cmat_t) + $bits(cupper_t) + 2 * INV_EXP_W;

  logic    [BD_W-1:0] bd_ring;
  cmat_t              b_ring;
  mexp_t              b_ring_x;
  cupper_t            d_ring;
  mexp_t              d_ring_x;
  cupper_t            d_hold;
  mexp_t              d_hold_x;

  gmd_inv_mdelay #(
      .WIDTH(BD_W),
      .LAG  (lag(-1, T_X))
  ) u_bd_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (shift),
      .wr_data({b_mat, b_x, d_upper, d_x}),
      .rd_en  (phase == phase_of(T_X - 1)),
      .rd_data(bd_ring)
  );

  assign {b_ring, b_ring_x, d_ring, d_ring_x} = bd_ring;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_XB)) begin
      d_hold   <= d_ring;
      d_hold_x <= d_ring_x;
    end
  end

  // CORE RESPONSES
  cupper_t a_inv;
  mexp_t   a_inv_x;
  cupper_t e_inv;
  mexp_t   e_inv_x;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_A_RSP)) begin
      a_inv   <= ldl.rsp_inv;
      a_inv_x <= ldl.rsp_exp;
    end
    if (phase == phase_of(T_E_RSP)) begin
      e_inv   <= ldl.rsp_inv;
      e_inv_x <= ldl.rsp_exp;
    end
  end

  // A INVERSE DELAY
  localparam int unsigned UPPER_W = $bits(cupper_t) + INV_EXP_W;

  cupper_t a_inv_ring;
  mexp_t   a_inv_ring_x;

  gmd_inv_mdelay #(
      .WIDTH(UPPER_W),
      .LAG  (lag(T_A_RSP + 1, T_F))
  ) u_a_inv_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (phase == phase_of(T_A_RSP + 1)),
      .wr_data({a_inv, a_inv_x}),
      .rd_en  (phase == phase_of(T_F - 1)),
      .rd_data({a_inv_ring, a_inv_ring_x})
  );

  // X DELAY
  localparam int unsigned MAT_W = $bits(cmat_t) + INV_EXP_W;

  cmat_t x_ring;
  mexp_t x_ring_x;

  gmd_inv_mdelay #(
      .WIDTH(MAT_W),
      .LAG  (lag(T_XB, T_Y))
  ) u_x_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (phase == phase_of(T_XB)),
      .wr_data({mul_out[0], mul_out_x[0]}),
      .rd_en  (phase == phase_of(T_Y - 1)),
      .rd_data({x_ring, x_ring_x})
  );

  // SCHUR COMPLEMENT REQUEST
  cupper_t                  e_upper;
  mexp_t                    e_x;
  logic    [INV_MANT_W-1:0] e_lambda;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_E_OUT)) begin
      e_upper  <= upper_of(add_out);
      e_x      <= add_out_x;
      e_lambda <= lambda_at(tags[T_E_OUT/PERIOD].lambda, add_out_x);
    end
  end

  function automatic logic [DIM-1:0] pad_mask(input logic [STREAM_CNT_W-1:0] num_streams,
                                              input int unsigned first);
    logic [DIM-1:0] mask;
    for (int unsigned i = 0; i < DIM; i++) mask[i] = (first + i >= num_streams);
    return mask;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) ldl.req_valid <= 1'b0;
    else ldl.req_valid <= (shift && launch) || due(phase, live, T_E_REQ - 1);
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      ldl.req_a           <= a_upper;
      ldl.req_exp         <= a_x;
      ldl.req_lambda_mant <= a_lambda;
      ldl.req_pad         <= pad_mask(tag.num_streams, 0);
      ldl.req_tag         <= {1'b0, tag.sc};
    end else if (phase == phase_of(T_E_REQ - 1)) begin
      ldl.req_a           <= e_upper;
      ldl.req_exp         <= e_x;
      ldl.req_lambda_mant <= e_lambda;
      ldl.req_pad         <= pad_mask(tags[(T_E_REQ-1)/PERIOD].num_streams, DIM);
      ldl.req_tag         <= {1'b1, tags[(T_E_REQ-1)/PERIOD].sc};
    end
  end

  // E INVERSE DELAY
  cupper_t e_inv_ring;
  mexp_t   e_inv_ring_x;

  gmd_inv_mdelay #(
      .WIDTH(UPPER_W),
      .LAG  (lag(T_E_RSP + 1, T_G + 4))
  ) u_e_inv_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (phase == phase_of(T_E_RSP + 1)),
      .wr_data({e_inv, e_inv_x}),
      .rd_en  (phase == phase_of(T_G + 3)),
      .rd_data({e_inv_ring, e_inv_ring_x})
  );

  // Y DELAY
  cmat_t y_ring;
  mexp_t y_ring_x;

  gmd_inv_mdelay #(
      .WIDTH(MAT_W),
      .LAG  (lag(T_Z, T_G))
  ) u_y_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (phase == phase_of(T_Z)),
      .wr_data({mul_out[1], mul_out_x[1]}),
      .rd_en  (phase == phase_of(T_G - 1)),
      .rd_data({y_ring, y_ring_x})
  );

  // E INVERSE AND Y TO THE POST-PROCESSING
  // Both pipes shift one cycle before the post-processing input, so their last stage holds the
  // subcarrier for the whole period in which the coupling unit reads it.
  localparam int unsigned E_HOLD_STAGES = lag(T_E_RSP, T_POST);
  localparam int unsigned Y_HOLD_STAGES = lag(T_Z, T_POST) + 1;

  if (phase_of(T_Z) == phase_of(T_POST - 1)) begin : g_hold_check
    $error("the Y copy would shift in the cycle that it is loaded");
  end

  cupper_t e_hold  [E_HOLD_STAGES];
  mexp_t   e_hold_x[E_HOLD_STAGES];
  cmat_t   y_hold  [Y_HOLD_STAGES];
  mexp_t   y_hold_x[Y_HOLD_STAGES];

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_POST - 1)) begin
      e_hold[0]   <= e_inv;
      e_hold_x[0] <= e_inv_x;
      for (int unsigned s = 1; s < E_HOLD_STAGES; s++) begin
        e_hold[s]   <= e_hold[s-1];
        e_hold_x[s] <= e_hold_x[s-1];
      end
      for (int unsigned s = 1; s < Y_HOLD_STAGES; s++) begin
        y_hold[s]   <= y_hold[s-1];
        y_hold_x[s] <= y_hold_x[s-1];
      end
    end
    if (phase == phase_of(T_Z)) begin
      y_hold[0]   <= mul_out[1];
      y_hold_x[0] <= mul_out_x[1];
    end
  end

  // F
  // Stage 0 feeds the post-processing, the last stage the G products.
  cmat_t f_mat[F_STAGES];
  mexp_t f_x  [F_STAGES];

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_F_OUT)) begin
      f_mat[0] <= add_out;
      f_x[0]   <= add_out_x;
      for (int unsigned s = 1; s < F_STAGES; s++) begin
        f_mat[s] <= f_mat[s-1];
        f_x[s]   <= f_x[s-1];
      end
    end
  end

  // ROW BLOCKS
  // Q_sa(i, j) = conj(h_fold[4a + j][4s + i]) with the Q1.15 value placed 7 bits up.
  localparam int unsigned Q_SHIFT = INV_FRAC - (IQ_W - 1);

  function automatic cmat_t q_block(input logic [DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] rows,
                                    input int unsigned s);
    cmat_t q;
    q = '0;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        if (DIM * s + i < NUM_STREAMS) begin
          q[mat_index(i, j)].re = mant_t'($signed(rows[j][DIM*s+i][IQ_W-1:0])) <<< Q_SHIFT;
          q[mat_index(i, j)].im = mant_t'($signed(rows[j][DIM*s+i][CPLX_W-1:IQ_W])) <<< Q_SHIFT;
        end
      end
    end
    return q;
  endfunction

  // G takes each antenna group twice, and the DRSD packer takes a third copy before the words.
  logic [PERIOD-1:0] g_reads;
  logic [PERIOD-1:0] drsd_reads;

  always_comb begin
    g_reads    = '0;
    drsd_reads = '0;
    g_reads[phase_of(T_G-1)] = 1'b1;
    g_reads[phase_of(T_G)] = 1'b1;
    g_reads[phase_of(T_G+3)] = 1'b1;
    g_reads[phase_of(T_G+4)] = 1'b1;
    drsd_reads[phase_of(T_DRSD_ROWS)] = 1'b1;
    drsd_reads[phase_of(T_DRSD_ROWS+1)] = 1'b1;
  end

  if ((phase_of(
          T_DRSD_ROWS
      ) == phase_of(
          T_G - 1
      )) || (phase_of(
          T_DRSD_ROWS
      ) == phase_of(
          T_G
      )) || (phase_of(
          T_DRSD_ROWS
      ) == phase_of(
          T_G + 3
      )) || (phase_of(
          T_DRSD_ROWS
      ) == phase_of(
          T_G + 4
      )) || (phase_of(
          T_DRSD_ROWS + 1
      ) == phase_of(
          T_G - 1
      )) || (phase_of(
          T_DRSD_ROWS + 1
      ) == phase_of(
          T_G
      )) || (phase_of(
          T_DRSD_ROWS + 1
      ) == phase_of(
          T_G + 3
      )) || (phase_of(
          T_DRSD_ROWS + 1
      ) == phase_of(
          T_G + 4
      ))) begin : g_rows_check
    $error("DRSD row reads share a phase with the G row reads");
  end

  always_comb begin
    h_rd_en = g_reads[phase] || drsd_reads[phase];
    h_rd_group = (phase == phase_of(T_G)) || (phase == phase_of(T_G + 4)) ||
        (phase == phase_of(T_DRSD_ROWS + 1));
    h_rd_bank = tags[(T_G-1)/PERIOD].bank;
    h_rd_sc = tags[(T_G-1)/PERIOD].sc;
    if (phase == phase_of(T_DRSD_ROWS)) begin
      h_rd_bank = tags[T_DRSD_ROWS/PERIOD].bank;
      h_rd_sc   = tags[T_DRSD_ROWS/PERIOD].sc;
    end else if (phase == phase_of(T_DRSD_ROWS + 1)) begin
      h_rd_bank = tags[(T_DRSD_ROWS+1)/PERIOD].bank;
      h_rd_sc   = tags[(T_DRSD_ROWS+1)/PERIOD].sc;
    end
  end

  // OPERAND SELECTION
  localparam conj_t NONE = '0;
  localparam conj_t ALL = '1;
  localparam conj_t HERM = herm_conj();

  always_comb begin
    mul_a[0]      = f_mat[F_STAGES-1];
    mul_a_conj[0] = NONE;
    mul_a_x[0]    = f_x[F_STAGES-1];
    mul_b[0]      = q_block(h_rows, 0);
    mul_b_conj[0] = ALL;
    mul_b_x[0]    = '0;
    mul_a[1]      = transpose(y_ring);
    mul_a_conj[1] = ALL;
    mul_a_x[1]    = y_ring_x;
    mul_b[1]      = q_block(h_rows, 1);
    mul_b_conj[1] = ALL;
    mul_b_x[1]    = '0;
    unique case (phase)
      phase_of(
          T_X
      ): begin
        mul_a[0]      = transpose(b_ring);
        mul_a_conj[0] = ALL;
        mul_a_x[0]    = b_ring_x;
        mul_b[0]      = herm_mat(a_inv);
        mul_b_conj[0] = HERM;
        mul_b_x[0]    = a_inv_x;
      end
      phase_of(
          T_XB
      ): begin
        mul_a[0]      = mul_out[0];
        mul_a_conj[0] = NONE;
        mul_a_x[0]    = mul_out_x[0];
        mul_b[0]      = b_ring;
        mul_b_conj[0] = NONE;
        mul_b_x[0]    = b_ring_x;
      end
      phase_of(
          T_Y
      ): begin
        mul_a[1]      = herm_mat(e_inv);
        mul_a_conj[1] = HERM;
        mul_a_x[1]    = e_inv_x;
        mul_b[1]      = x_ring;
        mul_b_conj[1] = NONE;
        mul_b_x[1]    = x_ring_x;
      end
      phase_of(
          T_Z
      ): begin
        mul_a[1]      = transpose(x_ring);
        mul_a_conj[1] = ALL;
        mul_a_x[1]    = x_ring_x;
        mul_b[1]      = mul_out[1];
        mul_b_conj[1] = NONE;
        mul_b_x[1]    = mul_out_x[1];
      end
      phase_of(
          T_G + 4
      ), phase_of(
          T_G + 5
      ): begin
        mul_a[0]      = y_ring;
        mul_a_conj[0] = NONE;
        mul_a_x[0]    = y_ring_x;
        mul_a[1]      = herm_mat(e_inv_ring);
        mul_a_conj[1] = HERM;
        mul_a_x[1]    = e_inv_ring_x;
      end
      default: ;
    endcase
  end

  always_comb begin
    add_a      = mul_out[0];
    add_a_conj = NONE;
    add_a_x    = mul_out_x[0];
    add_a_neg  = 1'b0;
    add_b      = mul_out[1];
    add_b_conj = NONE;
    add_b_x    = mul_out_x[1];
    add_b_neg  = 1'b1;
    unique case (phase)
      phase_of(
          T_E
      ): begin
        add_a      = herm_mat(d_hold);
        add_a_conj = HERM;
        add_a_x    = d_hold_x;
        add_b      = mul_out[0];
        add_b_x    = mul_out_x[0];
      end
      phase_of(
          T_F
      ): begin
        add_a      = herm_mat(a_inv_ring);
        add_a_conj = HERM;
        add_a_x    = a_inv_ring_x;
        add_b_neg  = 1'b0;
      end
      phase_of(
          T_GADD + 4
      ), phase_of(
          T_GADD + 5
      ): begin
        add_a_neg = 1'b1;
        add_b_neg = 1'b0;
      end
      default: ;
    endcase
  end

  // G BLOCK ROWS
  cmat_t g_left;
  mexp_t g_left_x;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_G0_OUT) || phase == phase_of(T_G0_OUT + 4)) begin
      g_left   <= add_out;
      g_left_x <= add_out_x;
    end
  end

  assign gn_en    = due(phase, live, T_G0_OUT + 1) || due(phase, live, T_G0_OUT + 5);
  assign gn_block = {add_out, g_left};
  assign gn_x     = {add_out_x, g_left_x};
  assign gn_e     = tags[(T_G0_OUT+1)/PERIOD].e;

  // ANTENNA VARIANCES
  // The second reads of the two antenna groups are copied at T_G + 11, so that the copy holds
  // for both calls, and the next subcarrier's reads only reach the first register.
  localparam int unsigned T_VARS = T_G0_OUT - 2;

  if (T_VARS < T_G + 6 || T_VARS > T_G + 12 || T_VARS + PERIOD < T_G0_OUT + 5) begin : g_vars_check
    $error("the variances do not hold for both row normalization calls");
  end

  logic [1:0][DIM-1:0][NOISE_W-1:0] vars_read;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_G + 4)) vars_read[0] <= h_vars;
    if (phase == phase_of(T_G + 5)) vars_read[1] <= h_vars;
    if (phase == phase_of(T_VARS)) gn_vars <= vars_read;
  end

  // POST-PROCESSING FEED
  always_comb begin
    post_diag_mant = '0;
    post_diag_exp  = '0;
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      if (k < DIM) begin
        post_diag_mant[k] = f_mat[0][mat_index(k, k)].re;
        post_diag_exp[k]  = f_x[0];
      end else begin
        post_diag_mant[k] = e_hold[E_HOLD_STAGES-1][upper_index(k-DIM, k-DIM, DIM)].re;
        post_diag_exp[k]  = e_hold_x[E_HOLD_STAGES-1];
      end
    end
  end

  assign post_valid = due(phase, live, T_POST);
  assign post_tag = tags[T_POST/PERIOD];
  assign post_diag_p = p_diags[T_POST/PERIOD];
  assign post_ill = ill[T_POST/PERIOD];

  // COUPLING PAIRS
  // [P^-1]_kj for k < 4 <= j is the (k, j - 4) entry of -Y^H.
  always_comb begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      for (int unsigned j = k + 1; j < NUM_STREAMS; j++) begin
        int unsigned p;
        p = pair_index(k, j, NUM_STREAMS);
        if (j < DIM) begin
          cpl_pair[p]   = f_mat[0][mat_index(k, j)];
          cpl_pair_x[p] = f_x[0];
        end else if (k >= DIM) begin
          cpl_pair[p]   = e_hold[E_HOLD_STAGES-1][upper_index(k-DIM, j-DIM, DIM)];
          cpl_pair_x[p] = e_hold_x[E_HOLD_STAGES-1];
        end else begin
          cpl_pair[p].re = -y_hold[Y_HOLD_STAGES-1][mat_index(j-DIM, k)].re;
          cpl_pair[p].im = y_hold[Y_HOLD_STAGES-1][mat_index(j-DIM, k)].im;
          cpl_pair_x[p]  = y_hold_x[Y_HOLD_STAGES-1];
        end
      end
    end
  end

  // WORD STROBES
  assign wr_en   = due(phase, live, T_WORD) || due(phase, live, T_WORD + 4);
  assign wr_word = (phase == phase_of(T_WORD + 4));
  assign wr_tag  = wr_word ? tags[(T_WORD+4)/PERIOD] : tags[T_WORD/PERIOD];
  assign wr_ill  = wr_word ? ill[(T_WORD+4)/PERIOD] : ill[T_WORD/PERIOD];

endmodule
