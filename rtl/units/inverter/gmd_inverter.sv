// Block Hermitian inverter: Gram matrix and folded rows in, MMSE or DRSD state words out.
module gmd_inverter
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX          = 8,
    parameter int unsigned NUM_STREAMS     = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024
) (
    input logic               clk,
    input logic               rst_n,
          gmd_row_if.dst      rows,
          gmd_gram_if.dst     gram,
          gmd_order_if.src    order,
          gmd_chol_if.dst     chol,
          gmd_state_wr_if.src state_wr
);

  localparam bit BLOCK = (NUM_STREAMS > DIM);
  localparam int unsigned GROUPS = (NUM_RX > DIM) ? 2 : 1;
  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned LDL_TAG_W = SC_W + 1;
  localparam int unsigned POST_TAG_W = SC_W + 3;
  localparam int unsigned DRSD_STREAMS = (NUM_STREAMS < LAYERS) ? NUM_STREAMS : LAYERS;
  localparam int unsigned PAIRS = pair_count(NUM_STREAMS);

  // DRSD and MMSE words share one write offset: the MMSE words wait WAIT periods for the DRSD path.
  localparam int unsigned T_MMSE = t_mmse_word(LDL_LATENCY, BLOCK) - 1;  // MMSE word 0 strobe
  localparam int unsigned WAIT = word_wait(LDL_LATENCY, BLOCK);
  localparam int unsigned T_ORDER = t_order(LDL_LATENCY, BLOCK);
  localparam int unsigned T_POST_DONE = t_post(LDL_LATENCY, BLOCK) + POST_LATENCY;
  localparam int unsigned T_HOLD = T_ORDER + CHOL_LATENCY + CHOL_IN_LATENCY + ROT_SPREAD + 1;
  localparam int unsigned T_ROWS = T_MMSE - 3;  // first DRSD row copy on h_rows
  localparam int SLOT = int'(PERIOD);

  if (NUM_RX > 2 * DIM || NUM_STREAMS > 2 * DIM || NUM_STREAMS < 2) begin : g_size_check
    $error("gmd_inverter supports 2 to 8 streams and up to 8 antennas");
  end
  if (!BLOCK && GROUPS > 1) begin : g_shape_check
    $error("gmd_inverter needs NUM_RX <= 4 when NUM_STREAMS <= 4");
  end
  if (MAX_SUBCARRIERS > 2 ** SC_W) begin : g_depth_check
    $error("MAX_SUBCARRIERS exceeds the subcarrier index");
  end
  if (WAIT == 0 || t_drsd_word(
          LDL_LATENCY, BLOCK
      ) != t_word(
          LDL_LATENCY, BLOCK
      )) begin : g_wait_check
    $error("the DRSD path no longer ends a whole number of periods after the MMSE words");
  end
  if (T_ORDER < T_POST_DONE + 2 || T_ORDER > T_POST_DONE + PERIOD + 1) begin : g_order_check
    $error("order leaves outside the post-processing result window");
  end
  if (CPL_LATENCY > POST_LATENCY || CPL_LATENCY + PERIOD <= POST_LATENCY) begin : g_cpl_check
    $error("the coupling results are not in place when the post-processing answers");
  end

  function automatic logic [PHASE_W-1:0] phase_of(input int offset);
    return PHASE_W'((offset + SLOT) % SLOT);
  endfunction

  // RESET REGISTER
  // Registered at the boundary like the data inputs, so hold buffers on the reset pin delay this
  // flop alone. It has no reset of its own, because it is the reset.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // SCHEDULE PHASE
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk) begin
    if (!rst_n_q) phase <= '0;
    else phase <= phase + 1'b1;
  end

  // INPUT CONVERSION
  logic                                launch;
  cupper_t                             a_upper;
  mexp_t                               a_x;
  logic     [ INV_MANT_W-1:0]          a_lambda;
  cmat_t                               b_mat;
  mexp_t                               b_x;
  cupper_t                             d_upper;
  mexp_t                               d_x;
  logic     [NUM_STREAMS-1:0][P_W-1:0] p_diag;
  pre_tag_t                            tag;

  gmd_inv_front #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_front (
      .clk     (clk),
      .rst_n   (rst_n_q),
      .phase   (phase),
      .gram    (gram),
      .launch  (launch),
      .a_upper (a_upper),
      .a_x     (a_x),
      .a_lambda(a_lambda),
      .b_mat   (b_mat),
      .b_x     (b_x),
      .d_upper (d_upper),
      .d_x     (d_x),
      .p_diag  (p_diag),
      .tag     (tag)
  );

  // ROW DELAY LINE
  logic                                         h_rd_en;
  logic                                         h_rd_bank;
  logic [SC_W-1:0]                              h_rd_sc;
  logic                                         h_rd_group;
  logic [ DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] h_rows;
  logic [ DIM-1:0][    NOISE_W-1:0]             h_vars;

  gmd_inv_hline #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_hline (
      .clk     (clk),
      .rst_n   (rst_n_q),
      .rows    (rows),
      .rd_en   (h_rd_en),
      .rd_bank (h_rd_bank),
      .rd_sc   (h_rd_sc),
      .rd_group(h_rd_group),
      .rd_rows (h_rows),
      .rd_vars (h_vars)
  );

  // LDL^H CORE
  gmd_ldl_if #(.TAG_W(LDL_TAG_W)) ldl ();

  gmd_ldl_core u_ldl (
      .clk  (clk),
      .rst_n(rst_n_q),
      .ldl  (ldl.core)
  );

  // SCHEDULE AND MATRIX UNITS
  logic                                       gn_en;
  cmat_t    [     GROUPS-1:0]                 gn_block;
  mexp_t    [     GROUPS-1:0]                 gn_x;
  logic     [      EXP_W-1:0]                 gn_e;
  logic     [ GROUPS*DIM-1:0][   NOISE_W-1:0] gn_vars;
  logic                                       post_valid;
  logic     [NUM_STREAMS-1:0][INV_MANT_W-1:0] post_diag_mant;
  logic     [NUM_STREAMS-1:0][ INV_EXP_W-1:0] post_diag_exp;
  logic     [NUM_STREAMS-1:0][       P_W-1:0] post_diag_p;
  pre_tag_t                                   post_tag;
  logic                                       post_ill;
  cmant_t   [      PAIRS-1:0]                 cpl_pair;
  mexp_t    [      PAIRS-1:0]                 cpl_pair_x;
  logic                                       wr_en;
  logic                                       wr_word;
  pre_tag_t                                   wr_tag;
  logic                                       wr_ill;

  if (BLOCK) begin : g_block
    cmat_t [1:0] block_out;
    mexp_t [1:0] block_x;
    logic [2*DIM-1:0][NOISE_W-1:0] block_vars;

    gmd_inv_block #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_block (
        .clk           (clk),
        .rst_n         (rst_n_q),
        .phase         (phase),
        .launch        (launch),
        .a_upper       (a_upper),
        .a_x           (a_x),
        .a_lambda      (a_lambda),
        .b_mat         (b_mat),
        .b_x           (b_x),
        .d_upper       (d_upper),
        .d_x           (d_x),
        .p_diag        (p_diag),
        .tag           (tag),
        .ldl           (ldl.sched),
        .h_rd_en       (h_rd_en),
        .h_rd_bank     (h_rd_bank),
        .h_rd_sc       (h_rd_sc),
        .h_rd_group    (h_rd_group),
        .h_rows        (h_rows),
        .h_vars        (h_vars),
        .gn_en         (gn_en),
        .gn_block      (block_out),
        .gn_x          (block_x),
        .gn_e          (gn_e),
        .gn_vars       (block_vars),
        .post_valid    (post_valid),
        .post_diag_mant(post_diag_mant),
        .post_diag_exp (post_diag_exp),
        .post_diag_p   (post_diag_p),
        .post_tag      (post_tag),
        .post_ill      (post_ill),
        .cpl_pair      (cpl_pair),
        .cpl_pair_x    (cpl_pair_x),
        .wr_en         (wr_en),
        .wr_word       (wr_word),
        .wr_tag        (wr_tag),
        .wr_ill        (wr_ill)
    );

    assign gn_block = block_out[GROUPS-1:0];
    assign gn_x     = block_x[GROUPS-1:0];
    assign gn_vars  = block_vars[GROUPS*DIM-1:0];
  end else begin : g_single
    gmd_inv_single #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_single (
        .clk           (clk),
        .rst_n         (rst_n_q),
        .phase         (phase),
        .launch        (launch),
        .a_upper       (a_upper),
        .a_x           (a_x),
        .a_lambda      (a_lambda),
        .p_diag        (p_diag),
        .tag           (tag),
        .ldl           (ldl.sched),
        .h_rd_en       (h_rd_en),
        .h_rd_bank     (h_rd_bank),
        .h_rd_sc       (h_rd_sc),
        .h_rows        (h_rows),
        .h_vars        (h_vars),
        .gn_en         (gn_en),
        .gn_block      (gn_block[0]),
        .gn_x          (gn_x[0]),
        .gn_e          (gn_e),
        .gn_vars       (gn_vars),
        .post_valid    (post_valid),
        .post_diag_mant(post_diag_mant),
        .post_diag_exp (post_diag_exp),
        .post_diag_p   (post_diag_p),
        .post_tag      (post_tag),
        .post_ill      (post_ill),
        .cpl_pair      (cpl_pair),
        .cpl_pair_x    (cpl_pair_x),
        .wr_en         (wr_en),
        .wr_word       (wr_word),
        .wr_tag        (wr_tag),
        .wr_ill        (wr_ill)
    );

    assign h_rd_group = 1'b0;

    // Only the A block exists in this build.
    logic unused_bd;
    assign unused_bd = ^{b_mat, b_x, d_upper, d_x};
  end

  // ROW NORMALIZATION AND FILTERED NOISE
  logic                                            unused_g_ready;
  logic    [DIM-1:0][DIM*GROUPS-1:0][G_CPLX_W-1:0] g_rows;
  logic    [DIM-1:0][   G_EXP_W-1:0]               g_exp;
  gnoise_t [DIM-1:0]                               g_noise;

  gmd_inv_gnorm #(
      .GROUPS(GROUPS)
  ) u_gnorm (
      .clk      (clk),
      .rst_n    (rst_n_q),
      .in_en    (gn_en),
      .in_block (gn_block),
      .in_x     (gn_x),
      .in_e     (gn_e),
      .in_vars  (gn_vars),
      .out_en   (unused_g_ready),
      .out_g    (g_rows),
      .out_exp  (g_exp),
      .out_noise(g_noise)
  );

  // BIAS AND ORDER
  // The post-processing SINR is no longer stored, because detection forms it per vector.
  logic                                        post_done;
  ufloat_t [NUM_STREAMS-1:0]                   post_bias;
  ufloat_t [NUM_STREAMS-1:0]                   unused_post_sinr;
  logic    [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] post_order;
  logic    [ POST_TAG_W-1:0]                   post_out_tag;
  ufloat_t [NUM_STREAMS-1:0]                   bias_q;
  logic    [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] order_q;
  logic                                        post_weak;
  logic    [       SC_W-1:0]                   order_sc_q;
  logic                                        order_bank_q;
  logic                                        order_drsd_q;
  logic                                        order_ill_q;
  logic                                        weak_q;

  gmd_inv_post #(
      .NUM_STREAMS(NUM_STREAMS),
      .TAG_W      (POST_TAG_W)
  ) u_post (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .in_valid      (post_valid),
      .in_diag_mant  (post_diag_mant),
      .in_diag_exp   (post_diag_exp),
      .in_diag_p     (post_diag_p),
      .in_lambda     (post_tag.lambda),
      .in_num_streams(post_tag.num_streams),
      .in_ill_shift  (post_tag.ill_shift),
      .in_tag        ({post_tag.drsd, post_ill, post_tag.bank, post_tag.sc}),
      .out_valid     (post_done),
      .out_bias      (post_bias),
      .out_sinr      (unused_post_sinr),
      .out_order     (post_order),
      .out_ill       (post_weak),
      .out_tag       (post_out_tag)
  );

  always_ff @(posedge clk) begin
    if (post_done) begin
      bias_q <= post_bias;
      order_q <= post_order;
      weak_q <= post_weak;
      {order_drsd_q, order_ill_q, order_bank_q, order_sc_q} <= post_out_tag;
    end
  end


  // COUPLING TERMS
  // The results are taken with the post-processing's, so both hold until word 1 is packed.
  logic                                cpl_done;
  logic [CPL_SH_W-1:0]                 cpl_sh;
  logic [   PAIRS-1:0][CPL_PAIR_W-1:0] cpl_pairs_out;
  logic [CPL_SH_W-1:0]                 c_sh_q;
  logic [   PAIRS-1:0][CPL_PAIR_W-1:0] pairs_q;

  gmd_inv_cpl #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .in_valid      (post_valid),
      .in_pair       (cpl_pair),
      .in_pair_x     (cpl_pair_x),
      .in_lambda     (post_tag.lambda),
      .in_num_streams(post_tag.num_streams),
      .out_valid     (cpl_done),
      .out_c_sh      (cpl_sh),
      .out_pair      (cpl_pairs_out)
  );

  always_ff @(posedge clk) begin
    if (post_done) begin
      c_sh_q  <= cpl_sh;
      pairs_q <= cpl_pairs_out;
    end
  end

  // ORDER TO THE PERMUTED CHOLESKY UNIT
  logic order_fresh;
  logic order_send;

  assign order_send = (phase == phase_of(T_ORDER - 1));

  always_ff @(posedge clk) begin
    if (!rst_n_q) order_fresh <= 1'b0;
    else if (post_done) order_fresh <= 1'b1;
    else if (order_send) order_fresh <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) order.valid <= 1'b0;
    else order.valid <= order_send && order_fresh && order_drsd_q;
  end

  always_ff @(posedge clk) begin
    if (order_send) begin
      order.bank <= order_bank_q;
      order.sc   <= order_sc_q;
      order.ill  <= order_ill_q || weak_q;
      for (int unsigned i = 0; i < LAYERS; i++) order.order[i] <= order_q[i][LAYER_IDX_W-1:0];
    end
  end

  // Streams past the fourth never reach the DRSD order.
  logic unused_order;
  always_comb begin
    unused_order = 1'b0;
    for (int unsigned i = 0; i < NUM_STREAMS; i++) begin
      if (i >= LAYERS) unused_order ^= ^order_q[i];
      else unused_order ^= ^order_q[i][STREAM_IDX_W-1:LAYER_IDX_W];
    end
  end

  // MMSE WORDS
  // The post-processing result stays in place for both words, so its weak-stream flag joins the core's here.
  logic                      word_ill;
  logic    [     WORD_W-1:0] mmse_data;
  gnoise_t [NUM_STREAMS-1:0] word_noise;

  assign word_ill = wr_ill || weak_q;

  // The rows in place are those of the word being packed, so in the large build stream k reads
  // row k mod 4.
  always_comb begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) word_noise[k] = g_noise[k%DIM];
  end

  gmd_inv_pack #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .GROUPS     (GROUPS),
      .WORD_W     (WORD_W)
  ) u_pack (
      .word       (wr_word),
      .g_rows     (g_rows),
      .g_exp      (g_exp),
      .bias       (bias_q),
      .noise      (word_noise),
      .c_sh       (c_sh_q),
      .pairs      (pairs_q),
      .order      (order_q),
      .ill        (word_ill),
      .num_streams(wr_tag.num_streams),
      .data       (mmse_data)
  );

  // DRSD ROWS
  // The rows of streams 0 to 3 are copied from the delay line's second read and travel in the
  // word 0 slot of the word delay until the rotations are in.
  localparam int unsigned DRSD_ROWS_W = NUM_RX * LAYERS * CPLX_W;

  logic [GROUPS-1:0][   DIM-1:0][LAYERS-1:0][CPLX_W-1:0] rows_copy;
  logic [NUM_RX-1:0][LAYERS-1:0][CPLX_W-1:0]             drsd_rows;

  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (phase == phase_of(T_ROWS + g)) begin
        rows_copy[g] <= '0;
        for (int unsigned a = 0; a < DIM; a++) begin
          for (int unsigned k = 0; k < DRSD_STREAMS; k++) rows_copy[g][a][k] <= h_rows[a][k];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NUM_RX; j++) drsd_rows[j] = rows_copy[j/DIM][j%DIM];
  end

  // WORD DELAY
  logic [WORD_W-1:0] early_data;
  logic [WORD_W-1:0] late_data;

  always_comb begin
    early_data = mmse_data;
    if (wr_tag.drsd) early_data = wr_word ? '0 : WORD_W'(drsd_rows);
  end

  gmd_inv_mdelay #(
      .WIDTH(WORD_W),
      .LAG  (2 * WAIT)
  ) u_word_delay (
      .clk    (clk),
      .rst_n  (rst_n_q),
      .wr_en  ((phase == phase_of(T_MMSE)) || (phase == phase_of(T_MMSE + 4))),
      .wr_data(early_data),
      .rd_en  ((phase == phase_of(T_MMSE - 1)) || (phase == phase_of(T_MMSE + 3))),
      .rd_data(late_data)
  );

  // Stage s holds the subcarrier whose MMSE word 0 left 8 s + 1 to 8 s + 8 cycles ago.
  logic     [WAIT:0] late_live;
  logic     [WAIT:0] late_ill;
  pre_tag_t          late_tags [WAIT+1];

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      late_live <= '0;
      late_ill  <= '0;
    end else if (phase == phase_of(T_MMSE)) begin
      late_live <= {late_live[WAIT-1:0], wr_en};
      late_ill  <= {late_ill[WAIT-1:0], word_ill};
    end
  end

  always_ff @(posedge clk) begin
    if (phase == phase_of(T_MMSE)) begin
      late_tags[0] <= wr_tag;
      for (int unsigned s = 1; s <= WAIT; s++) late_tags[s] <= late_tags[s-1];
    end
  end

  // CHOLESKY INPUT REGISTERS
  // Every field is copied at the port, so that hold buffers on an input net never sit in front of
  // the rotation decode and its fan-out.
  logic                  chol_valid_q;
  logic       [     1:0] chol_rot_q;
  logic       [SC_W-1:0] chol_sc_q;
  rot_state_t            chol_factor_q;
  logic       [ P_W-1:0] chol_lambda_d_q;
  ufloat_t               chol_lambda_inv_q;
  logic                  chol_ill_q;

  always_ff @(posedge clk) begin
    if (!rst_n_q) chol_valid_q <= 1'b0;
    else chol_valid_q <= chol.valid;
  end

  always_ff @(posedge clk) begin
    chol_rot_q        <= chol.rot;
    chol_sc_q         <= chol.sc;
    chol_factor_q     <= chol.factor;
    chol_lambda_d_q   <= chol.lambda_d;
    chol_lambda_inv_q <= chol.lambda_inv;
    chol_ill_q        <= chol.ill;
  end

  // ROTATION ENABLES
  // One registered enable per rotation drives that rotation's register alone.
  logic       [ROTATIONS-1:0] rot_write;
  rot_state_t                 rot_factor;

  always_ff @(posedge clk) begin
    if (!rst_n_q) rot_write <= '0;
    else begin
      for (int unsigned r = 0; r < ROTATIONS; r++) begin
        rot_write[r] <= chol_valid_q && chol_rot_q == 2'(r);
      end
    end
  end

  always_ff @(posedge clk) rot_factor <= chol_factor_q;

  // ROTATIONS
  rot_state_t [ROTATIONS-1:0] rots_in;
  rot_state_t [ROTATIONS-1:0] rots_hold;
  logic       [      P_W-1:0] lambda_d_in;
  logic       [      P_W-1:0] lambda_d_hold;
  ufloat_t                    lambda_inv_in;
  ufloat_t                    lambda_inv_hold;
  logic                       chol_ill_in;
  logic                       chol_ill_hold;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < ROTATIONS; r++) begin
      if (rot_write[r]) rots_in[r] <= rot_factor;
    end
    if (chol_valid_q && chol_rot_q == 2'(ROTATIONS - 1)) begin
      lambda_d_in   <= chol_lambda_d_q;
      lambda_inv_in <= chol_lambda_inv_q;
      chol_ill_in   <= chol_ill_q;
    end
    if (phase == phase_of(T_HOLD)) begin
      rots_hold       <= rots_in;
      lambda_d_hold   <= lambda_d_in;
      lambda_inv_hold <= lambda_inv_in;
      chol_ill_hold   <= chol_ill_in;
    end
  end

  // The subcarrier index of the rotations is checked against the order in the checker only.
  logic unused_chol_sc;
  assign unused_chol_sc = ^chol_sc_q;

  // WRITE STROBES
  logic     fin_en;
  logic     fin_word;
  pre_tag_t fin_tag;
  logic     fin_ill;

  assign fin_word = (phase == phase_of(T_MMSE + 4));
  assign fin_en = ((phase == phase_of(
      T_MMSE
  )) && late_live[WAIT-1]) || (fin_word && late_live[WAIT]);
  assign fin_tag = fin_word ? late_tags[WAIT] : late_tags[WAIT-1];
  assign fin_ill = fin_word ? late_ill[WAIT] : late_ill[WAIT-1];

  // Tag fields that are carried but not used here
  logic unused_tag;
  assign unused_tag = ^{post_tag, fin_tag, unused_post_sinr, cpl_done};

  // DRSD WORDS
  logic [WORD_W-1:0] drsd_data;

  gmd_inv_drsd_pack #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) u_drsd_pack (
      .word       (fin_word),
      .h_fold     (late_data[DRSD_ROWS_W-1:0]),
      .rots       (rots_hold),
      .e          (fin_tag.e),
      .lambda_d   (lambda_d_hold),
      .lambda_inv (lambda_inv_hold),
      .ill        (fin_ill || chol_ill_hold),
      .num_streams(fin_tag.num_streams),
      .data       (drsd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n_q) state_wr.valid <= 1'b0;
    else state_wr.valid <= fin_en;
  end

  always_ff @(posedge clk) begin
    if (fin_en) begin
      state_wr.bank    <= fin_tag.bank;
      state_wr.sc      <= fin_tag.sc;
      state_wr.word    <= fin_word;
      state_wr.data    <= fin_tag.drsd ? drsd_data : late_data;
      state_wr.last_sc <= fin_tag.last;
      state_wr.ill     <= fin_word && (fin_ill || (fin_tag.drsd && chol_ill_hold));
    end
  end

endmodule
