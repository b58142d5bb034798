// State word assembly from normalized G rows, the post-processing results and the coupling terms.
module gmd_inv_pack
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_RX      = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned GROUPS      = 2,
    parameter int unsigned WORD_W      = state_word_w(NUM_RX),
    parameter int unsigned PAIRS       = pair_count(NUM_STREAMS)
) (
    input  logic                                                       word,
    input  logic    [         DIM-1:0][  DIM*GROUPS-1:0][G_CPLX_W-1:0] g_rows,
    input  logic    [         DIM-1:0][     G_EXP_W-1:0]               g_exp,
    input  ufloat_t [ NUM_STREAMS-1:0]                                 bias,
    input  gnoise_t [ NUM_STREAMS-1:0]                                 noise,        // unscaled
    input  logic    [    CPL_SH_W-1:0]                                 c_sh,
    input  logic    [       PAIRS-1:0][  CPL_PAIR_W-1:0]               pairs,        // row-major, k < j
    input  logic    [ NUM_STREAMS-1:0][STREAM_IDX_W-1:0]               order,
    input  logic                                                       ill,
    input  logic    [STREAM_CNT_W-1:0]                                 num_streams,
    output logic    [      WORD_W-1:0]                                 data
);

  localparam int unsigned HALF = NUM_STREAMS / 2;
  localparam int unsigned SPLIT = (NUM_STREAMS + 3) / 4;
  localparam int unsigned G_W = G_CPLX_W * NUM_RX;
  localparam int unsigned BLOCK_W = mmse_block_w(NUM_RX);
  localparam int unsigned CPL_LSB = HALF * BLOCK_W;
  localparam int unsigned ORDER_W = STREAM_IDX_W * NUM_STREAMS;
  localparam int unsigned ORDER_LSB = CPL_LSB + CPL_SH_W + CPL_PAIR_W * cpl_pairs(NUM_STREAMS, 1);
  localparam bit ROWS_PER_WORD = (NUM_STREAMS > DIM);

  if (BLOCK_W != G_W + G_EXP_W + 2 * UFLOAT_W) begin : g_block_check
    $error("MMSE stream block width differs from its fields");
  end
  if (cpl_pairs(NUM_STREAMS, 0) + cpl_pairs(NUM_STREAMS, 1) != PAIRS) begin : g_pair_check
    $error("the two words do not hold every coupling pair once");
  end
  if (CPL_LSB + CPL_SH_W + CPL_PAIR_W * cpl_pairs(
          NUM_STREAMS, 0
      ) > WORD_W || ORDER_LSB + ORDER_W + 1 > WORD_W) begin : g_fit_check
    $error("MMSE state does not fit the state word");
  end

  typedef struct packed {
    ufloat_t            noise;
    ufloat_t            bias;
    logic [G_EXP_W-1:0] g_exp;
    logic [G_W-1:0]     g;
  } stream_block_t;

  // Pair lists of the two words: pairs within the word's half, then the pairs across the halves
  // with k below SPLIT in word 0 and the others in word 1.
  typedef int unsigned pair_list_t[PAIRS];

  function automatic pair_list_t pair_list(input int unsigned w);
    pair_list_t  list;
    int unsigned n;
    int unsigned first;
    list  = '{default: 0};
    n     = 0;
    first = w * HALF;
    for (int unsigned k = first; k < first + HALF; k++) begin
      for (int unsigned j = k + 1; j < first + HALF; j++) begin
        list[n] = pair_index(k, j, NUM_STREAMS);
        n++;
      end
    end
    for (int unsigned k = (w == 0) ? 0 : SPLIT; k < ((w == 0) ? SPLIT : HALF); k++) begin
      for (int unsigned j = HALF; j < NUM_STREAMS; j++) begin
        list[n] = pair_index(k, j, NUM_STREAMS);
        n++;
      end
    end
    return list;
  endfunction

  localparam pair_list_t LIST_0 = pair_list(0);
  localparam pair_list_t LIST_1 = pair_list(1);

  // NOISE SCALING
  // The state holds N_k x 4^(b_e + 1), with b_e the exponent of the stream's bias.
  typedef logic signed [GNOISE_EXP_W:0] scaled_exp_t;

  function automatic ufloat_t scaled_noise(input gnoise_t unscaled,
                                           input logic signed [FEXP_W-1:0] bias_exp);
    scaled_exp_t exponent;
    exponent = scaled_exp_t'(unscaled.exp) + (scaled_exp_t'(bias_exp) <<< 1) + scaled_exp_t'(2);
    if (unscaled.mant == '0 || exponent < -(2 ** (FEXP_W - 1))) return '0;
    if (exponent >= 2 ** (FEXP_W - 1)) return '{exp: {1'b0, {(FEXP_W - 1) {1'b1}}}, mant: '1};
    return '{exp: FEXP_W'(exponent), mant: unscaled.mant};
  endfunction

  always_comb begin
    data = '0;

    // STREAM BLOCKS
    for (int unsigned j = 0; j < HALF; j++) begin
      int unsigned   stream;
      int unsigned   row;
      stream_block_t block;
      stream = (word ? HALF : 0) + j;
      row    = ROWS_PER_WORD ? j : stream;
      block  = '0;
      if (stream < num_streams) begin
        for (int unsigned a = 0; a < NUM_RX; a++) block.g[G_CPLX_W*a+:G_CPLX_W] = g_rows[row][a];
        block.g_exp = g_exp[row];
        block.bias  = bias[stream];
        block.noise = scaled_noise(noise[stream], bias[stream].exp);
      end
      data[BLOCK_W*j+:BLOCK_W] = block;
    end

    // COUPLING BLOCK
    data[CPL_LSB+:CPL_SH_W] = c_sh;
    if (word) begin
      for (int unsigned n = 0; n < cpl_pairs(NUM_STREAMS, 1); n++) begin
        data[CPL_LSB+CPL_SH_W+CPL_PAIR_W*n+:CPL_PAIR_W] = pairs[LIST_1[n]];
      end
      data[ORDER_LSB+:ORDER_W] = order;
      data[ORDER_LSB+ORDER_W]  = ill;
    end else begin
      for (int unsigned n = 0; n < cpl_pairs(NUM_STREAMS, 0); n++) begin
        data[CPL_LSB+CPL_SH_W+CPL_PAIR_W*n+:CPL_PAIR_W] = pairs[LIST_0[n]];
      end
    end
  end

endmodule
