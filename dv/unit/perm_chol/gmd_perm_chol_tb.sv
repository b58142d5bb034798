// Flat-port harness around the permuted Cholesky unit for the unit test.
module gmd_perm_chol_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned ENTRIES = NUM_STREAMS * (NUM_STREAMS + 1) / 2,
    localparam int unsigned ORDER_W = LAYERS * LAYER_IDX_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        gram_valid,
    input  logic [   ENTRIES*2*P_W-1:0] gram_p_upper,
    input  logic [$bits(pre_tag_t)-1:0] gram_tag,
    input  logic                        order_valid,
    input  logic                        order_bank,
    input  logic [            SC_W-1:0] order_sc,
    input  logic [         ORDER_W-1:0] order_order,
    input  logic                        order_ill,
    output logic                        chol_valid,
    output logic [                 1:0] chol_rot,
    output logic [            SC_W-1:0] chol_sc,
    output logic [     ROT_BLOCK_W-1:0] chol_factor,
    output logic [             P_W-1:0] chol_lambda_d,
    output logic [        UFLOAT_W-1:0] chol_lambda_inv,
    output logic                        chol_ill
);

  gmd_gram_if #(.NUM_STREAMS(NUM_STREAMS)) gram ();
  gmd_order_if order_link ();
  gmd_chol_if chol ();

  assign gram.valid       = gram_valid;
  assign gram.p_upper     = gram_p_upper;
  assign gram.tag         = gram_tag;
  assign order_link.valid = order_valid;
  assign order_link.bank  = order_bank;
  assign order_link.sc    = order_sc;
  assign order_link.order = order_order;
  assign order_link.ill   = order_ill;

  assign chol_valid       = chol.valid;
  assign chol_rot         = chol.rot;
  assign chol_sc          = chol.sc;
  assign chol_factor      = chol.factor;
  assign chol_lambda_d    = chol.lambda_d;
  assign chol_lambda_inv  = chol.lambda_inv;
  assign chol_ill         = chol.ill;

  gmd_perm_chol u_perm_chol (
      .clk  (clk),
      .rst_n(rst_n),
      .gram (gram),
      .order(order_link),
      .chol (chol)
  );

endmodule
