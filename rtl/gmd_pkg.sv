// Shared widths, number formats and encodings of Garganey-MIMO.
package gmd_pkg;

  // BUILD CEILINGS
  localparam int unsigned MAX_RX = 8;
  localparam int unsigned MAX_STREAMS = 8;

  // RESET
  localparam int unsigned RESET_LATENCY = 1;  // cycles from rst_n rising until every register has left reset

  // PORT FORMATS
  localparam int unsigned IQ_W = 16;  // Q1.15 per component
  localparam int unsigned CPLX_W = 2 * IQ_W;  // {Q, I}, I in the low half
  localparam int unsigned NOISE_W = 32;  // U0.32 per antenna
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLR_LANES = 40;
  localparam int unsigned LLR_BEAT_W = LLR_LANES * LLR_W;
  localparam int unsigned PRIOR_BEAT_W = LLR_BEAT_W;  // s_axis_prior beats have the LLR layout
  localparam int unsigned CHAINS = 2;  // retained chains, at most one per bank

  // DESCRIPTOR FIELDS
  localparam int unsigned PKT_ID_W = 8;
  localparam int unsigned SC_W = 10;  // subcarrier index
  localparam int unsigned SC_CNT_W = 11;  // subcarrier count, 1 to MAX_SUBCARRIERS
  localparam int unsigned SYM_W = 12;  // symbol index and count, count 1 to 4095
  localparam int unsigned STREAM_CNT_W = 4;
  localparam int unsigned STREAM_IDX_W = 3;
  localparam int unsigned QAM_W = 3;
  localparam int unsigned LLR_SCALE_W = 8;  // U4.4
  localparam int unsigned MAX_AXIS_BITS = 5;
  localparam int unsigned MAX_SYM_BITS = 2 * MAX_AXIS_BITS;
  localparam int unsigned REC_LLR_W = 7;  // LLRs per record, up to 80
  localparam int unsigned BANKS = 2;
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned CMPL_DEPTH = 8;

  // PREPROCESSING FORMATS
  localparam int unsigned EXP_W = 4;  // block exponent e, 0 to 15
  localparam int unsigned P_W = 38;  // Gram entries, signed, P_FRAC fraction bits
  localparam int unsigned P_FRAC = 30;
  localparam int unsigned FLOOR_W = 32;  // regularization floor, U2.30
  localparam int unsigned ILL_SHIFT_W = 4;
  localparam int unsigned SC_PERIOD = 8;  // cycles per subcarrier in preprocessing

  // INVERTER MATRIX FORMAT
  // Block floating point: every entry of one matrix shares one exponent.
  localparam int unsigned INV_MANT_W = 24;  // signed mantissa per component
  localparam int unsigned INV_EXP_W = 8;  // signed matrix exponent

  // STATE FIELD FORMATS
  localparam int unsigned G_MANT_W = 12;  // signed mantissa per component of G
  localparam int unsigned G_FRAC = G_MANT_W - 1;  // G_kj = mantissa x 2^(g_exp - G_FRAC)
  localparam int unsigned G_EXP_W = 6;  // signed row exponent
  localparam int unsigned FMANT_W = 16;  // unsigned float mantissa, [2^15, 2^16) or 0
  localparam int unsigned FEXP_W = 6;  // signed float exponent
  localparam int unsigned UFLOAT_W = FMANT_W + FEXP_W;
  localparam int unsigned CPL_W = 10;  // coupling term lambda [P^-1]_kj, signed mantissa per component
  localparam int unsigned CPL_SH_W = 4;  // c = mantissa x 2^(-10 - c_sh)
  localparam int unsigned CPL_PAIR_W = 2 * CPL_W;

  // DETECTION FORMATS
  localparam int unsigned EST_W = 18;  // unbiased estimate, Q4.14 per component
  localparam int unsigned EST_FRAC = 14;
  localparam int unsigned XBAR_W = 16;  // soft mean, Q2.14 per component
  localparam int unsigned XBAR_FRAC = 14;
  localparam int unsigned VAR_W = 16;  // soft variance, U2.14
  localparam int unsigned VAR_FRAC = 14;
  localparam int unsigned SOFT_LATENCY = 16;  // half 0 on det to the vector's soft symbols
  localparam int unsigned LIN_LATENCY = 40;  // linear detector, det to est
  localparam int unsigned R_LS_W = 23;  // round(2^22 / ls), reciprocal of the LLR scale

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ENCODINGS
  typedef enum logic [QAM_W-1:0] {
    QAM_NONE = 3'd0,
    QAM_4    = 3'd1,
    QAM_16   = 3'd2,
    QAM_64   = 3'd3,
    QAM_256  = 3'd4,
    QAM_1024 = 3'd5
  } qam_e;

  typedef enum logic {
    MODE_MMSE = 1'b0,
    MODE_DRSD = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    BANK_FREE     = 2'd0,
    BANK_FILLING  = 2'd1,
    BANK_READY    = 2'd2,
    BANK_DRAINING = 2'd3
  } bank_state_e;

  typedef enum logic [1:0] {
    PATH_MMSE  = 2'd0,
    PATH_DRSD  = 2'd1,
    PATH_ERASE = 2'd2
  } path_e;

  typedef enum logic [1:0] {
    OUTCOME_OK      = 2'd0,
    OUTCOME_ABORTED = 2'd1,
    OUTCOME_DRAINED = 2'd2  // a release of its chain made the pass a drain
  } outcome_e;

  // Unsigned float: value = mant * 2^(exp - 15), zero when mant is zero
  typedef struct packed {
    logic signed [FEXP_W-1:0] exp;
    logic [FMANT_W-1:0]       mant;
  } ufloat_t;

  // Descriptor as pushed by software. A repass carries its chain's shape, copied at the push.
  typedef struct packed {
    logic [PKT_ID_W-1:0]                     pkt_id;
    mode_e                                   mode;
    logic                                    counter_hyp;  // DRSD counter-hypotheses
    logic                                    pair;  // DRSD with two soft streams per rotation
    logic                                    keep;  // retain the bank after the pass
    logic                                    prior;  // one prior record per vector
    logic                                    repass;  // detection-only pass of chain source_id
    logic [PKT_ID_W-1:0]                     source_id;
    logic [STREAM_CNT_W-1:0]                 num_streams;
    logic [STREAM_CNT_W-1:0]                 num_rx;
    logic [MAX_STREAMS-1:0][QAM_W-1:0]       qam;  // stream 0 in the low bits
    logic [SC_CNT_W-1:0]                     num_sc;
    logic [SYM_W-1:0]                        num_sym;
    logic [LLR_SCALE_W-1:0]                  llr_scale;
  } desc_t;

  // Per-subcarrier tag through preprocessing
  typedef struct packed {
    logic                    bank;
    logic [SC_W-1:0]         sc;
    logic                    last;  // last subcarrier of the packet
    logic [EXP_W-1:0]        e;
    logic [P_W-1:0]          lambda;  // unsigned, P_FRAC fraction bits
    logic [STREAM_CNT_W-1:0] num_streams;
    logic [ILL_SHIFT_W-1:0]  ill_shift;
    logic                    drsd;  // DRSD packet
    logic                    pair;  // DRSD pair form
  } pre_tag_t;

  // Per-vector tag through detection
  typedef struct packed {
    logic [PKT_ID_W-1:0]               pkt_id;
    logic [SYM_W-1:0]                  sym;
    logic [SC_W-1:0]                   sc;
    logic                              first;  // first record of the packet
    logic                              last;  // last record of the packet
    logic                              erasure;
    logic                              counter_hyp;  // DRSD counter-hypotheses
    logic                              pair;  // DRSD pair form
    logic [STREAM_CNT_W-1:0]           num_streams;
    logic [MAX_STREAMS-1:0][QAM_W-1:0] qam;
    logic [LLR_SCALE_W-1:0]            llr_scale;
    logic [REC_LLR_W-1:0]              rec_llrs;  // LLRs in the record
  } vec_tag_t;

  // LLR record sideband on m_axis_llr
  typedef struct packed {
    logic                last;  // last record of the packet
    logic                first;  // first record of the packet
    logic                erasure;
    logic                ill;
    logic [SC_W-1:0]     sc;
    logic [SYM_W-1:0]    sym;
    logic [PKT_ID_W-1:0] pkt_id;
  } llr_user_t;
  localparam int unsigned TUSER_W = $bits(llr_user_t);

  // Prior record of one vector, in the LLR interfaces' layout: stream s, bit slot j in [s][j]
  typedef logic [MAX_STREAMS-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] prior_rec_t;

  // Completion queue entry
  typedef struct packed {
    logic                            prior_frame;  // missing or early prior tlast in the pass
    logic                            repass;
    logic                            retained;  // KEEP honoured: bank retained after the pass
    logic [SC_CNT_W-1:0]             ill_count;
    logic [SYM_W+SC_CNT_W-1:0]       erasures;
    logic [SYM_W+SC_CNT_W-1:0]       records;
    outcome_e                        outcome;
    logic [PKT_ID_W-1:0]             pkt_id;
  } cmpl_t;

  // STATE MEMORY
  // Two words per subcarrier; word h holds streams [h*NUM_STREAMS/2, (h+1)*NUM_STREAMS/2)
  localparam int unsigned STATE_WORDS = 2;

  // HELPERS
  function automatic int unsigned state_word_w(input int unsigned num_rx);
    return (num_rx > 4) ? 1280 : 1024;
  endfunction

  // MMSE stream block: g, g_exp, bias, noise
  function automatic int unsigned mmse_block_w(input int unsigned num_rx);
    return 2 * G_MANT_W * num_rx + G_EXP_W + 2 * UFLOAT_W;
  endfunction

  // Coupling pairs held by state word 0 and word 1 (Microarchitecture, "State layout")
  function automatic int unsigned cpl_pairs(input int unsigned num_streams, input int unsigned word);
    int unsigned half;
    int unsigned split;
    half  = num_streams / 2;
    split = (num_streams + 3) / 4;
    if (word == 0) return half * (half - 1) / 2 + split * half;
    return half * (half - 1) / 2 + (half - split) * half;
  endfunction

  function automatic logic [255:0][R_LS_W-1:0] r_ls_table();
    logic [255:0][R_LS_W-1:0] table_out;
    table_out[0] = '0;
    for (int ls = 1; ls < 256; ls++) table_out[ls] = R_LS_W'(((1 << 23) + ls) / (2 * ls));
    return table_out;
  endfunction

  localparam logic [255:0][R_LS_W-1:0] R_LS_TABLE = r_ls_table();

  function automatic logic [2:0] qam_axis_bits(input logic [QAM_W-1:0] code);
    return (code >= 3'd1 && code <= 3'd5) ? code : 3'd0;
  endfunction

  function automatic logic [REC_LLR_W-1:0] rec_llr_count(
      input logic [MAX_STREAMS-1:0][QAM_W-1:0] qam, input logic [STREAM_CNT_W-1:0] num_streams);
    logic [REC_LLR_W-1:0] total;
    total = '0;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (s < num_streams) total += REC_LLR_W'(2 * qam_axis_bits(qam[s]));
    end
    return total;
  endfunction

endpackage
