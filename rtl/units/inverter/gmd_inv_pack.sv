// State word assembly from normalized G rows and the post-processing results.
module gmd_inv_pack
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_RX      = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned GROUPS      = 2,
    parameter int unsigned WORD_W      = state_word_w(NUM_RX)
) (
    input  logic                                                     word,
    input  logic    [         DIM-1:0][  DIM*GROUPS-1:0][CPLX_W-1:0] g_rows,
    input  logic    [         DIM-1:0][     G_EXP_W-1:0]             g_exp,
    input  ufloat_t [ NUM_STREAMS-1:0]                               bias,
    input  ufloat_t [ NUM_STREAMS-1:0]                               sinr,
    input  logic    [ NUM_STREAMS-1:0][STREAM_IDX_W-1:0]             order,
    input  logic                                                     ill,
    input  logic    [STREAM_CNT_W-1:0]                               num_streams,
    output logic    [      WORD_W-1:0]                               data
);

  localparam int unsigned HALF = NUM_STREAMS / 2;
  localparam int unsigned G_W = CPLX_W * NUM_RX;
  localparam int unsigned BLOCK_W = G_W + G_EXP_W + 2 * UFLOAT_W;
  localparam int unsigned ORDER_W = STREAM_IDX_W * NUM_STREAMS;
  localparam int unsigned ORDER_LSB = HALF * BLOCK_W;
  localparam bit ROWS_PER_WORD = (NUM_STREAMS > DIM);

  typedef struct packed {
    ufloat_t            sinr;
    ufloat_t            bias;
    logic [G_EXP_W-1:0] g_exp;
    logic [G_W-1:0]     g;
  } stream_block_t;

  always_comb begin
    data = '0;
    for (int unsigned j = 0; j < HALF; j++) begin
      int unsigned   stream;
      int unsigned   row;
      stream_block_t block;
      stream = (word ? HALF : 0) + j;
      row    = ROWS_PER_WORD ? j : stream;
      block  = '0;
      if (stream < num_streams) begin
        for (int unsigned a = 0; a < NUM_RX; a++) block.g[CPLX_W*a+:CPLX_W] = g_rows[row][a];
        block.g_exp = g_exp[row];
        block.bias  = bias[stream];
        block.sinr  = sinr[stream];
      end
      data[BLOCK_W*j+:BLOCK_W] = block;
    end
    if (word) begin
      data[ORDER_LSB+:ORDER_W] = order;
      data[ORDER_LSB+ORDER_W]  = ill;
    end
  end

endmodule
