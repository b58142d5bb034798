// Matrix types, index helpers and schedule offsets of the block inverter.
package gmd_inv_pkg;
  import gmd_pkg::*;

  // MATRIX SHAPE
  localparam int unsigned DIM = 4;
  localparam int unsigned CELLS = DIM * DIM;
  localparam int unsigned UPPER = DIM * (DIM + 1) / 2;
  localparam int unsigned INV_FRAC = INV_MANT_W - 2;  // mantissa bit length after normalization
  localparam int unsigned WEIGHT_W = 11;  // signed weight exponent before normalization
  localparam int unsigned PROD_W = 2 * INV_MANT_W + 3;  // four complex products summed
  localparam int unsigned SUM_W = INV_MANT_W + 2;  // two aligned mantissas summed
  localparam int unsigned PERIOD = SC_PERIOD;
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam int signed MEXP_MIN = -(2 ** (INV_EXP_W - 1));
  localparam int signed MEXP_MAX = 2 ** (INV_EXP_W - 1) - 1;
  localparam int unsigned ALIGN_MAX = 31;
  localparam int unsigned G_CPLX_W = 2 * G_MANT_W;  // stored G entry, real part low
  localparam int unsigned GNOISE_EXP_W = 12;  // signed exponent of the unscaled filtered noise

  // TYPES
  typedef logic signed [INV_MANT_W-1:0] mant_t;
  typedef logic signed [INV_EXP_W-1:0] mexp_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;

  typedef struct packed {
    mant_t im;
    mant_t re;
  } cmant_t;

  typedef cmant_t [CELLS-1:0] cmat_t;  // entry (i, j) at index DIM i + j
  typedef cmant_t [UPPER-1:0] cupper_t;  // upper triangle, row-major
  typedef logic [CELLS-1:0] conj_t;  // entries taken conjugated

  // Filtered noise before the bias scaling: value mant x 2^(exp - 15), zero as mant and exp 0
  typedef struct packed {
    logic signed [GNOISE_EXP_W-1:0] exp;
    logic [FMANT_W-1:0]             mant;
  } gnoise_t;

  // INDEX HELPERS
  function automatic int unsigned upper_index(input int unsigned i, input int unsigned j,
                                              input int unsigned n);
    return i * n - (i * (i - 1)) / 2 + (j - i);
  endfunction

  function automatic int unsigned mat_index(input int unsigned i, input int unsigned j);
    return DIM * i + j;
  endfunction

  // Hermitian expansion of an upper triangle with a real diagonal
  function automatic cmat_t herm_mat(input cupper_t upper);
    cmat_t full;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) begin
        if (i <= j) full[mat_index(i, j)] = upper[upper_index(i, j, DIM)];
        else full[mat_index(i, j)] = upper[upper_index(j, i, DIM)];
        if (i == j) full[mat_index(i, j)].im = '0;
      end
    end
    return full;
  endfunction

  function automatic conj_t herm_conj();
    conj_t flags;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) flags[mat_index(i, j)] = (i > j);
    end
    return flags;
  endfunction

  // Transpose, which gives M^H with an all-ones conjugate mask
  function automatic cmat_t transpose(input cmat_t mat);
    cmat_t result;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = 0; j < DIM; j++) result[mat_index(i, j)] = mat[mat_index(j, i)];
    end
    return result;
  endfunction

  function automatic cupper_t upper_of(input cmat_t mat);
    cupper_t upper;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = i; j < DIM; j++) begin
        upper[upper_index(i, j, DIM)] = mat[mat_index(i, j)];
        if (i == j) upper[upper_index(i, j, DIM)].im = '0;
      end
    end
    return upper;
  endfunction

  // Regularization lambda (P_FRAC fraction bits) as a mantissa at matrix exponent x
  function automatic logic [INV_MANT_W-1:0] lambda_at(input logic [P_W-1:0] lambda, input mexp_t x);
    localparam int unsigned WIDE_W = P_W + INV_MANT_W + 1;
    int signed shift;
    logic [WIDE_W-1:0] wide;
    logic [WIDE_W-1:0] half;
    shift = int'(P_FRAC) - int'(INV_FRAC) + int'(x);
    wide  = WIDE_W'(lambda);
    if (shift > 0) begin
      half = (shift > WIDE_W) ? '0 : (wide >> (shift - 1));
      wide = (half + 1'b1) >> 1;
    end else if (-shift > INV_MANT_W) begin
      wide = (lambda == '0) ? '0 : '1;
    end else begin
      wide = wide << (-shift);
    end
    return (wide >= WIDE_W'(2 ** INV_MANT_W)) ? '1 : wide[INV_MANT_W-1:0];
  endfunction

  // COUPLING PAIRS
  // Pair (k, j), k < j, of n streams in row-major order
  function automatic int unsigned pair_count(input int unsigned n);
    return n * (n - 1) / 2;
  endfunction

  function automatic int unsigned pair_index(input int unsigned k, input int unsigned j,
                                             input int unsigned n);
    return k * n - (k * (k + 1)) / 2 + (j - k - 1);
  endfunction

  localparam int unsigned CPL_LATENCY = 21;  // coupling unit, input to results in place

  // SCHEDULE OFFSETS
  // Offsets count cycles from a subcarrier's A request, which is at phase 0.
  function automatic int unsigned next_at(input int unsigned earliest, input int unsigned phase);
    return earliest + ((phase + PERIOD - (earliest % PERIOD)) % PERIOD);
  endfunction

  localparam int unsigned PH_X = 1;
  localparam int unsigned PH_Y = 5;
  localparam int unsigned PH_G_SINGLE = 2;
  localparam int unsigned MUL_LATENCY = 7;
  localparam int unsigned ADD_LATENCY = 6;
  localparam int unsigned NOISE_Q_FRAC = 16;  // bit length of the largest rounded G component
  localparam int unsigned GNOISE_LATENCY = 10;  // aligned rows to the filtered noise
  localparam int unsigned GNORM_LATENCY = GNOISE_LATENCY + 1;  // rows held to meet the noise
  localparam int unsigned LDL_LATENCY = gmd_ldl_pkg::CORE_LATENCY;
  localparam int unsigned POST_LATENCY = gmd_ldl_pkg::POST_LATENCY;
  localparam int unsigned G_TO_WORD = MUL_LATENCY + ADD_LATENCY + 1 + GNORM_LATENCY + 1;

  function automatic int unsigned t_x(input int unsigned ldl_latency);
    return next_at(ldl_latency + 1, PH_X);
  endfunction

  function automatic int unsigned t_e_req(input int unsigned ldl_latency);
    return t_x(ldl_latency) + 2 * MUL_LATENCY + ADD_LATENCY + 7;
  endfunction

  function automatic int unsigned t_y(input int unsigned ldl_latency);
    return next_at(t_e_req(ldl_latency) + ldl_latency + 1, PH_Y);
  endfunction

  // F goes to the post-processing at once, and the G products wait whole periods for its result.
  function automatic int unsigned t_post_block(input int unsigned ldl_latency);
    return t_y(ldl_latency) + 2 * MUL_LATENCY + ADD_LATENCY + 1;
  endfunction

  function automatic int unsigned g_wait_block();
    if (POST_LATENCY + 2 <= G_TO_WORD) return 0;
    return (POST_LATENCY + 2 - G_TO_WORD + PERIOD - 1) / PERIOD;
  endfunction

  function automatic int unsigned t_g_block(input int unsigned ldl_latency);
    return t_post_block(ldl_latency) + PERIOD * g_wait_block();
  endfunction

  function automatic int unsigned t_g_single(input int unsigned ldl_latency);
    int unsigned earliest;
    earliest = ldl_latency + 3;
    if (ldl_latency + 2 + POST_LATENCY > earliest + MUL_LATENCY + GNORM_LATENCY)
      earliest = ldl_latency + 2 + POST_LATENCY - MUL_LATENCY - GNORM_LATENCY;
    return next_at(earliest, PH_G_SINGLE);
  endfunction

  // MMSE words leave the matrix path here, word 1 four cycles after word 0.
  function automatic int unsigned t_mmse_word(input int unsigned ldl_latency, input bit block);
    if (block) return t_g_block(ldl_latency) + G_TO_WORD;
    return t_g_single(ldl_latency) + MUL_LATENCY + GNORM_LATENCY + 1;
  endfunction

  // DRSD PATH
  // Each rotation passes CHOL_IN_LATENCY input registers before its own, rotation 3 may come up
  // to ROT_PERIOD (ROTATIONS - 1) cycles after rotation 0, then the rotations are copied to a
  // hold register, and word 0 is packed from that copy.
  localparam int unsigned CHOL_IN_LATENCY = 2;  // port copy, then per-rotation enables
  localparam int unsigned ROT_SPREAD = gmd_drsd_pkg::ROT_PERIOD * (gmd_drsd_pkg::ROTATIONS - 1);
  localparam int unsigned CHOL_TO_WORD = CHOL_IN_LATENCY + ROT_SPREAD + 3;

  function automatic int unsigned t_post(input int unsigned ldl_latency, input bit block);
    if (block) return t_post_block(ldl_latency);
    return t_mmse_word(ldl_latency, 1'b0) - POST_LATENCY - 2;
  endfunction

  // The order is sent from the post-processing result registers, which hold for one period, at
  // the cycle that puts the DRSD words on the MMSE words' phase.
  function automatic int unsigned t_order(input int unsigned ldl_latency, input bit block);
    int unsigned earliest;
    int unsigned target;
    earliest = t_post(ldl_latency, block) + POST_LATENCY + 2;
    target   = t_mmse_word(ldl_latency, block) % PERIOD;
    for (int unsigned t = earliest; t < earliest + PERIOD; t++) begin
      if ((t + gmd_drsd_pkg::CHOL_LATENCY + CHOL_TO_WORD) % PERIOD == target) return t;
    end
    return earliest;
  endfunction

  function automatic int unsigned t_drsd_word(input int unsigned ldl_latency, input bit block);
    return t_order(ldl_latency, block) + gmd_drsd_pkg::CHOL_LATENCY + CHOL_TO_WORD;
  endfunction

  // Whole periods that the MMSE words wait for the DRSD path
  function automatic int unsigned word_wait(input int unsigned ldl_latency, input bit block);
    int unsigned mmse;
    int unsigned drsd;
    mmse = t_mmse_word(ldl_latency, block);
    drsd = t_drsd_word(ldl_latency, block);
    if (drsd <= mmse) return 0;
    return (drsd - mmse + PERIOD - 1) / PERIOD;
  endfunction

  // Word 0 write in both modes, with word 1 four cycles later
  function automatic int unsigned t_word(input int unsigned ldl_latency, input bit block);
    return t_mmse_word(ldl_latency, block) + PERIOD * word_wait(ldl_latency, block);
  endfunction

endpackage
