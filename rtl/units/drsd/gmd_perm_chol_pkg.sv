// Working formats and stage counts of the permuted Cholesky unit.
package gmd_perm_chol_pkg;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  // WORD LENGTHS
  localparam int unsigned ACC_FRAC = 2 * CHOL_FRAC;  // exact sums of factor products
  localparam int unsigned ACC_W = 60;  // P x 2^18 less up to three complex products
  localparam int unsigned PIVOT_RAW_W = ACC_W - (ACC_FRAC - P_FRAC);
  localparam int unsigned ROOT_W = 21;  // reciprocal square root, U1.20
  localparam int unsigned ROOT_SHIFT_W = 4;
  localparam int unsigned RSQRT_IN_W = 32;
  localparam int unsigned THRESH_W = P_W + (1 << ILL_SHIFT_W);
  localparam int unsigned SLOT_W = 4;  // orders in flight
  localparam int unsigned BEATS = 2;  // cycles of one rotation in the layer steps
  localparam int unsigned DIAG_LANES = LAYERS / BEATS;

  // STAGE COUNTS
  localparam int unsigned RSQRT_LATENCY = 10;
  localparam int unsigned MUL_LATENCY = 2;
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned ROW_DONE = 2 + RSQRT_LATENCY + MUL_LATENCY + 1;  // pivot, clamp, root, product, round
  localparam int unsigned UPDATE_LATENCY = MUL_LATENCY + 3;  // second beat, products, sum, subtract
  localparam int unsigned EXP_LATENCY = 4;
  localparam int unsigned FRONT_LATENCY = 5;  // order to the first layer's input register

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CHOL_W-1:0] chol_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } acc_cplx_t;

  typedef struct packed {
    chol_t im;
    chol_t re;
  } chol_cplx_t;

  // One beat of a rotation between layer steps. The first beat carries the real parts and the
  // even diagonal entries, the second the imaginary parts and the odd ones.
  typedef struct packed {
    acc_t [DIAG_LANES-1:0]             acc_diag;   // P x 2^18 less the squared rows above
    acc_t [OFF_PAIRS-1:0]              acc_off;
    logic [DIAG_LANES-1:0][CHOL_W-1:0] r_diag;     // unsigned
    chol_t [OFF_PAIRS-1:0]             r_off;
    logic [LAYERS-1:0]                 used;       // layer holds a used stream
    logic [P_W-1:0]                    lambda_d;
    logic                              ill;        // a pivot of this beat was clamped
    logic                              second;     // second beat of the rotation
  } chol_beat_t;

  // One rotation's rows, both beats joined
  typedef struct packed {
    logic [LAYERS-1:0][CHOL_W-1:0] r_diag;
    chol_cplx_t [OFF_PAIRS-1:0]    r_off;
  } chol_rows_t;

  // Diagonal entry k travels in beat k % 2 and lane k / 2.
  function automatic int unsigned diag_beat(input int unsigned k);
    return k % BEATS;
  endfunction

  function automatic int unsigned diag_lane(input int unsigned k);
    return k / BEATS;
  endfunction

  function automatic int unsigned layer_latency(input int unsigned j);
    return diag_beat(j) + ROW_DONE + ((j < LAYERS - 1) ? UPDATE_LATENCY : 0);
  endfunction

  function automatic int unsigned chain_latency();
    int unsigned total = 0;
    for (int unsigned j = 0; j < LAYERS; j++) total += layer_latency(j);
    return total;
  endfunction

endpackage
