// Block Hermitian inverter: Gram matrix and folded rows in, MMSE state words out.
module gmd_inverter
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_RX          = 8,
    parameter int unsigned NUM_STREAMS     = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024
) (
    input logic               clk,
    input logic               rst_n,
          gmd_row_if.dst      rows,
          gmd_gram_if.dst     gram,
          gmd_state_wr_if.src state_wr
);

  localparam bit BLOCK = (NUM_STREAMS > DIM);
  localparam int unsigned GROUPS = (NUM_RX > DIM) ? 2 : 1;
  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned LDL_TAG_W = SC_W + 1;

  if (NUM_RX > 2 * DIM || NUM_STREAMS > 2 * DIM || NUM_STREAMS < 2) begin : g_size_check
    $error("gmd_inverter supports 2 to 8 streams and up to 8 antennas");
  end
  if (!BLOCK && GROUPS > 1) begin : g_shape_check
    $error("gmd_inverter needs NUM_RX <= 4 when NUM_STREAMS <= 4");
  end
  if (MAX_SUBCARRIERS > 2 ** SC_W) begin : g_depth_check
    $error("MAX_SUBCARRIERS exceeds the subcarrier index");
  end

  // SCHEDULE PHASE
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  // INPUT CONVERSION
  logic                      launch;
  cupper_t                   a_upper;
  mexp_t                     a_x;
  logic     [INV_MANT_W-1:0] a_lambda;
  cmat_t                     b_mat;
  mexp_t                     b_x;
  cupper_t                   d_upper;
  mexp_t                     d_x;
  pre_tag_t                  tag;

  gmd_inv_front #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_front (
      .clk     (clk),
      .rst_n   (rst_n),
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
      .tag     (tag)
  );

  // ROW DELAY LINE
  logic                                         h_rd_en;
  logic                                         h_rd_bank;
  logic [SC_W-1:0]                              h_rd_sc;
  logic                                         h_rd_group;
  logic [ DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] h_rows;

  gmd_inv_hline #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_hline (
      .clk     (clk),
      .rows    (rows),
      .rd_en   (h_rd_en),
      .rd_bank (h_rd_bank),
      .rd_sc   (h_rd_sc),
      .rd_group(h_rd_group),
      .rd_rows (h_rows)
  );

  // LDL^H CORE
  gmd_ldl_if #(.TAG_W(LDL_TAG_W)) ldl ();

  gmd_ldl_core u_ldl (
      .clk  (clk),
      .rst_n(rst_n),
      .ldl  (ldl.core)
  );

  // SCHEDULE AND MATRIX UNITS
  logic                                       gn_en;
  cmat_t    [     GROUPS-1:0]                 gn_block;
  mexp_t    [     GROUPS-1:0]                 gn_x;
  logic     [      EXP_W-1:0]                 gn_e;
  logic                                       post_valid;
  logic     [NUM_STREAMS-1:0][INV_MANT_W-1:0] post_diag_mant;
  logic     [NUM_STREAMS-1:0][ INV_EXP_W-1:0] post_diag_exp;
  pre_tag_t                                   post_tag;
  logic                                       wr_en;
  logic                                       wr_word;
  pre_tag_t                                   wr_tag;
  logic                                       wr_ill;

  if (BLOCK) begin : g_block
    cmat_t [1:0] block_out;
    mexp_t [1:0] block_x;

    gmd_inv_block #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_block (
        .clk           (clk),
        .rst_n         (rst_n),
        .phase         (phase),
        .launch        (launch),
        .a_upper       (a_upper),
        .a_x           (a_x),
        .a_lambda      (a_lambda),
        .b_mat         (b_mat),
        .b_x           (b_x),
        .d_upper       (d_upper),
        .d_x           (d_x),
        .tag           (tag),
        .ldl           (ldl.sched),
        .h_rd_en       (h_rd_en),
        .h_rd_bank     (h_rd_bank),
        .h_rd_sc       (h_rd_sc),
        .h_rd_group    (h_rd_group),
        .h_rows        (h_rows),
        .gn_en         (gn_en),
        .gn_block      (block_out),
        .gn_x          (block_x),
        .gn_e          (gn_e),
        .post_valid    (post_valid),
        .post_diag_mant(post_diag_mant),
        .post_diag_exp (post_diag_exp),
        .post_tag      (post_tag),
        .wr_en         (wr_en),
        .wr_word       (wr_word),
        .wr_tag        (wr_tag),
        .wr_ill        (wr_ill)
    );

    assign gn_block = block_out[GROUPS-1:0];
    assign gn_x     = block_x[GROUPS-1:0];
  end else begin : g_single
    gmd_inv_single #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_single (
        .clk           (clk),
        .rst_n         (rst_n),
        .phase         (phase),
        .launch        (launch),
        .a_upper       (a_upper),
        .a_x           (a_x),
        .a_lambda      (a_lambda),
        .tag           (tag),
        .ldl           (ldl.sched),
        .h_rd_en       (h_rd_en),
        .h_rd_bank     (h_rd_bank),
        .h_rd_sc       (h_rd_sc),
        .h_rows        (h_rows),
        .gn_en         (gn_en),
        .gn_block      (gn_block[0]),
        .gn_x          (gn_x[0]),
        .gn_e          (gn_e),
        .post_valid    (post_valid),
        .post_diag_mant(post_diag_mant),
        .post_diag_exp (post_diag_exp),
        .post_tag      (post_tag),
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

  // ROW NORMALIZATION
  logic                                       unused_g_ready;
  logic [DIM-1:0][DIM*GROUPS-1:0][CPLX_W-1:0] g_rows;
  logic [DIM-1:0][   G_EXP_W-1:0]             g_exp;

  gmd_inv_gnorm #(
      .GROUPS(GROUPS)
  ) u_gnorm (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_en   (gn_en),
      .in_block(gn_block),
      .in_x    (gn_x),
      .in_e    (gn_e),
      .out_en  (unused_g_ready),
      .out_g   (g_rows),
      .out_exp (g_exp)
  );

  // BIAS, SINR AND ORDER
  logic                                        post_done;
  ufloat_t [NUM_STREAMS-1:0]                   post_bias;
  ufloat_t [NUM_STREAMS-1:0]                   post_sinr;
  logic    [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] post_order;
  logic    [       SC_W-1:0]                   post_sc;
  ufloat_t [NUM_STREAMS-1:0]                   bias_q;
  ufloat_t [NUM_STREAMS-1:0]                   sinr_q;
  logic    [NUM_STREAMS-1:0][STREAM_IDX_W-1:0] order_q;

  gmd_inv_post #(
      .NUM_STREAMS(NUM_STREAMS),
      .TAG_W      (SC_W)
  ) u_post (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (post_valid),
      .in_diag_mant  (post_diag_mant),
      .in_diag_exp   (post_diag_exp),
      .in_lambda     (post_tag.lambda),
      .in_num_streams(post_tag.num_streams),
      .in_tag        (post_tag.sc),
      .out_valid     (post_done),
      .out_bias      (post_bias),
      .out_sinr      (post_sinr),
      .out_order     (post_order),
      .out_tag       (post_sc)
  );

  always_ff @(posedge clk) begin
    if (post_done) begin
      bias_q  <= post_bias;
      sinr_q  <= post_sinr;
      order_q <= post_order;
    end
  end

  // Tag fields that are carried but not used here, and post_sc, which only the checker reads
  logic unused_tag;
  assign unused_tag = ^{post_tag, wr_tag, post_sc};

  // STATE WORDS
  logic [WORD_W-1:0] word_data;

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
      .sinr       (sinr_q),
      .order      (order_q),
      .ill        (wr_ill),
      .num_streams(wr_tag.num_streams),
      .data       (word_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) state_wr.valid <= 1'b0;
    else state_wr.valid <= wr_en;
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      state_wr.bank    <= wr_tag.bank;
      state_wr.sc      <= wr_tag.sc;
      state_wr.word    <= wr_word;
      state_wr.data    <= word_data;
      state_wr.last_sc <= wr_tag.last;
      state_wr.ill     <= wr_ill && wr_word;
    end
  end

endmodule
