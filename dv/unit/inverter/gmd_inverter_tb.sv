// Flat-port wrapper that puts the inverter's interfaces in reach of the testbench.
module gmd_inverter_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX      = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned WORD_W      = state_word_w(NUM_RX),
    parameter int unsigned ENTRIES     = NUM_STREAMS * (NUM_STREAMS + 1) / 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      row_valid,
    input  logic     [$clog2(NUM_RX)-1:0]             row_index,
    input  logic                                      row_last,
    input  logic     [   NUM_STREAMS-1:0][CPLX_W-1:0] row_h_fold,
    input  logic     [       NOISE_W-1:0]             row_noise_var,
    input  pre_tag_t                                  row_tag,
    input  logic                                      gram_valid,
    input  logic     [       ENTRIES-1:0][ 2*P_W-1:0] gram_p_upper,
    input  pre_tag_t                                  gram_tag,
    output logic                                      order_valid,
    output logic     [          SC_W-1:0]             order_sc,
    output logic     [        LAYERS-1:0][LAYER_IDX_W-1:0] order_order,
    output logic                                      order_ill,
    input  logic                                      chol_valid,
    input  logic     [               1:0]             chol_rot,
    input  logic     [          SC_W-1:0]             chol_sc,
    input  rot_state_t                                chol_factor,
    input  logic     [           P_W-1:0]             chol_lambda_d,
    input  ufloat_t                                   chol_lambda_inv,
    input  logic                                      chol_ill,
    output logic                                      wr_valid,
    output logic                                      wr_bank,
    output logic     [          SC_W-1:0]             wr_sc,
    output logic                                      wr_word,
    output logic     [        WORD_W-1:0]             wr_data,
    output logic                                      wr_last_sc,
    output logic                                      wr_ill
);

  gmd_row_if #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();

  gmd_gram_if #(.NUM_STREAMS(NUM_STREAMS)) gram ();

  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();

  gmd_order_if order ();

  gmd_chol_if chol ();

  assign rows.valid    = row_valid;
  assign rows.row      = row_index;
  assign rows.last_row = row_last;
  assign rows.h_norm   = '0;
  assign rows.h_fold   = row_h_fold;
  assign rows.noise_var = row_noise_var;
  assign rows.tag      = row_tag;

  assign gram.valid    = gram_valid;
  assign gram.p_upper  = gram_p_upper;
  assign gram.tag      = gram_tag;

  assign chol.valid      = chol_valid;
  assign chol.rot        = chol_rot;
  assign chol.sc         = chol_sc;
  assign chol.factor     = chol_factor;
  assign chol.lambda_d   = chol_lambda_d;
  assign chol.lambda_inv = chol_lambda_inv;
  assign chol.ill        = chol_ill;

  gmd_inverter #(
      .NUM_RX     (NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_inverter (
      .clk     (clk),
      .rst_n   (rst_n),
      .rows    (rows.dst),
      .gram    (gram.dst),
      .order   (order.src),
      .chol    (chol.dst),
      .state_wr(state_wr.src)
  );

  assign wr_valid   = state_wr.valid;
  assign wr_bank    = state_wr.bank;
  assign wr_sc      = state_wr.sc;
  assign wr_word    = state_wr.word;
  assign wr_data    = state_wr.data;
  assign wr_last_sc = state_wr.last_sc;
  assign wr_ill     = state_wr.ill;

  assign order_valid = order.valid;
  assign order_sc    = order.sc;
  assign order_order = order.order;
  assign order_ill   = order.ill;

endmodule
