// Schedule and datapath of the one-call inversion and of G for builds of up to four streams.
module gmd_inv_single
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_W-1:0] phase,
    // launch from the front end
    input logic launch,
    input cupper_t a_upper,
    input mexp_t a_x,
    input logic [INV_MANT_W-1:0] a_lambda,
    input logic [NUM_STREAMS-1:0][P_W-1:0] p_diag,
    input pre_tag_t tag,
    // LDL^H core
    gmd_ldl_if.sched ldl,
    // row delay line
    output logic h_rd_en,
    output logic h_rd_bank,
    output logic [SC_W-1:0] h_rd_sc,
    input logic [DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] h_rows,
    input logic [DIM-1:0][NOISE_W-1:0] h_vars,
    // row normalization
    output logic gn_en,
    output cmat_t gn_block,
    output mexp_t gn_x,
    output logic [EXP_W-1:0] gn_e,
    output logic [DIM-1:0][NOISE_W-1:0] gn_vars,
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
  localparam int unsigned T_A_RSP = L;
  localparam int unsigned T_G = t_g_single(L);
  localparam int unsigned T_G_OUT = T_G + MUL_LATENCY;
  localparam int unsigned T_WORD = t_mmse_word(L, 1'b0) - 1;
  // The bias and SINR arrive one cycle before word 0 and hold until word 1 is out.
  localparam int unsigned T_POST = t_post(L, 1'b0);
  localparam int unsigned T_DRSD_ROWS = T_WORD - 4;
  localparam int unsigned STAGES = (T_WORD + 4) / PERIOD + 1;
  localparam int SLOT = int'(PERIOD);

  function automatic logic [PHASE_W-1:0] phase_of(input int offset);
    return PHASE_W'((offset + SLOT) % SLOT);
  endfunction

  function automatic int unsigned lag(input int written, input int used);
    return 1 + (used - 2 - written) / SLOT;
  endfunction

  if (T_POST <= T_A_RSP + 1 || T_POST > T_A_RSP + PERIOD) begin : g_post_check
    $error("post-processing input falls outside the A^-1 register window");
  end
  if (phase_of(T_DRSD_ROWS) == phase_of(T_G - 1)) begin : g_rows_check
    $error("DRSD row read shares a phase with the G row read");
  end

  // PER-SUBCARRIER PIPES
  logic     [STAGES-1:0] live;
  logic     [STAGES-1:0] ill;
  logic     [STAGES-1:0] ill_next;
  pre_tag_t              tags     [STAGES];
  logic                  shift;

  assign shift = (phase == phase_of(-1));

  always_comb begin
    ill_next = ill;
    ill_next[T_A_RSP/PERIOD] = ill_next[T_A_RSP/PERIOD] |
        (ldl.rsp_valid && ldl.rsp_ill && (phase == phase_of(T_A_RSP)));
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

  // CORE REQUEST AND RESPONSE
  function automatic logic [DIM-1:0] pad_mask(input logic [STREAM_CNT_W-1:0] num_streams);
    logic [DIM-1:0] mask;
    for (int unsigned i = 0; i < DIM; i++) mask[i] = (i >= num_streams);
    return mask;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) ldl.req_valid <= 1'b0;
    else ldl.req_valid <= shift && launch;
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      ldl.req_a           <= a_upper;
      ldl.req_exp         <= a_x;
      ldl.req_lambda_mant <= a_lambda;
      ldl.req_pad         <= pad_mask(tag.num_streams);
      ldl.req_tag         <= {1'b0, tag.sc};
    end
  end

  cupper_t a_inv;
  mexp_t   a_inv_x;
  cupper_t a_inv_ring;
  mexp_t   a_inv_ring_x;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_A_RSP)) begin
      a_inv   <= ldl.rsp_inv;
      a_inv_x <= ldl.rsp_exp;
    end
  end

  // A^-1 waits for the post-processing, which is slower than the G path.
  gmd_inv_mdelay #(
      .WIDTH($bits(cupper_t) + INV_EXP_W),
      .LAG  (lag(T_A_RSP + 1, T_G))
  ) u_a_inv_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (phase == phase_of(T_A_RSP + 1)),
      .wr_data({a_inv, a_inv_x}),
      .rd_en  (phase == phase_of(T_G - 1)),
      .rd_data({a_inv_ring, a_inv_ring_x})
  );

  // G = A^-1 Q
  localparam int unsigned Q_SHIFT = INV_FRAC - (IQ_W - 1);

  cmat_t q;

  always_comb begin
    q = '0;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        if (i < NUM_STREAMS) begin
          q[mat_index(i, j)].re = mant_t'($signed(h_rows[j][i][IQ_W-1:0])) <<< Q_SHIFT;
          q[mat_index(i, j)].im = mant_t'($signed(h_rows[j][i][CPLX_W-1:IQ_W])) <<< Q_SHIFT;
        end
      end
    end
  end

  gmd_cmat_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_a     (herm_mat(a_inv_ring)),
      .in_a_conj(herm_conj()),
      .in_a_x   (a_inv_ring_x),
      .in_b     (q),
      .in_b_conj('1),
      .in_b_x   ('0),
      .out_mat  (gn_block),
      .out_x    (gn_x)
  );

  // The DRSD packer takes a second copy of the rows just before the words.
  always_comb begin
    h_rd_en   = 1'b0;
    h_rd_bank = tags[(T_G-1)/PERIOD].bank;
    h_rd_sc   = tags[(T_G-1)/PERIOD].sc;
    if (phase == phase_of(T_G - 1)) begin
      h_rd_en = 1'b1;
    end else if (phase == phase_of(T_DRSD_ROWS)) begin
      h_rd_en   = 1'b1;
      h_rd_bank = tags[T_DRSD_ROWS/PERIOD].bank;
      h_rd_sc   = tags[T_DRSD_ROWS/PERIOD].sc;
    end
  end

  assign gn_en = due(phase, live, T_G_OUT);
  assign gn_e  = tags[T_G_OUT/PERIOD].e;

  // ANTENNA VARIANCES
  always_ff @(posedge clk) begin
    if (phase == phase_of(T_G)) gn_vars <= h_vars;
  end

  // POST-PROCESSING FEED
  always_comb begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      post_diag_mant[k] = a_inv[upper_index(k, k, DIM)].re;
      post_diag_exp[k]  = a_inv_x;
    end
  end

  assign post_valid = due(phase, live, T_POST);
  assign post_tag = tags[T_POST/PERIOD];
  assign post_diag_p = p_diags[T_POST/PERIOD];
  assign post_ill = ill[T_POST/PERIOD];

  // COUPLING PAIRS
  // A copy of the off-diagonal entries holds for the period in which the coupling unit reads them.
  cmant_t [pair_count(NUM_STREAMS)-1:0] pair_hold;
  mexp_t                                pair_hold_x;

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_POST - 1)) begin
      for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
        for (int unsigned j = k + 1; j < NUM_STREAMS; j++) begin
          pair_hold[pair_index(k, j, NUM_STREAMS)] <= a_inv[upper_index(k, j, DIM)];
        end
      end
      pair_hold_x <= a_inv_x;
    end
  end

  assign cpl_pair = pair_hold;
  assign cpl_pair_x = {pair_count(NUM_STREAMS) {pair_hold_x}};

  // WORD STROBES
  // Both words come from the same normalized rows, which hold until the next subcarrier.
  assign wr_en = due(phase, live, T_WORD) || due(phase, live, T_WORD + 4);
  assign wr_word = (phase == phase_of(T_WORD + 4));
  assign wr_tag = wr_word ? tags[(T_WORD+4)/PERIOD] : tags[T_WORD/PERIOD];
  assign wr_ill = wr_word ? ill[(T_WORD+4)/PERIOD] : ill[T_WORD/PERIOD];

endmodule
