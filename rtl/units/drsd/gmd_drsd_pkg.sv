// Formats, layouts and constants of the dimension-reduction soft detector.
package gmd_drsd_pkg;
  import gmd_pkg::*;

  // SHAPE
  localparam int unsigned LAYERS = 4;
  localparam int unsigned ROTATIONS = 4;
  localparam int unsigned OFF_PAIRS = LAYERS * (LAYERS - 1) / 2;  // (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam int unsigned MAX_CANDS = 18;
  localparam int unsigned VEC_PERIOD = 4;  // cycles per DRSD vector
  localparam int unsigned ROT_PERIOD = 2;  // cycles per rotation in the permuted Cholesky unit
  localparam int unsigned CHOL_RING = 64;  // subcarriers of both banks held while the order is formed

  // PAIR MODE
  localparam int unsigned PAIR_VEC_PERIOD = 8;  // cycles per pair vector
  localparam int unsigned PAIR_ROTATIONS = 2;
  localparam int unsigned PAIR_SLICES = 4;  // lane cycles per pair rotation
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned PAIR_BASE = 8;  // nearest points of each soft stream in the base set
  localparam int unsigned MAX_PAIR_CANDS = 70;  // 64 base pairs and 6 counter-hypotheses
  localparam int unsigned PAIR_COND_EST = 11;  // conditional estimates of a per rotation
  localparam int unsigned CAND_PAIR_LATENCY = 18;  // pair rotation in to its slice 0 out

  // STORED FORMATS
  localparam int unsigned R_MANT_W = 20;
  localparam int unsigned R_EXP_W = 6;
  localparam logic signed [R_EXP_W-1:0] R_EXP_MIN = {1'b1, {(R_EXP_W - 1) {1'b0}}};  // all-zero factor
  localparam int unsigned HW_EXP_W = 6;
  localparam int unsigned LAYER_IDX_W = 2;
  localparam int unsigned ROT_BLOCK_W = 334;

  // DRSD FLOOR
  localparam int unsigned DRSD_FLOOR_SHIFT = 16;

  // PERMUTED CHOLESKY
  localparam int unsigned CHOL_FRAC = 24;
  localparam int unsigned CHOL_W = 28;
  localparam int unsigned CHOL_LATENCY = 88;  // order in to rotation 0 out

  // DETECTION FORMATS
  localparam int unsigned DET_FRONT_LATENCY = 35;  // half 0 of a vector in to its rotation 0 out
  localparam int unsigned DET_FRAC = 18;
  localparam int unsigned Z_W = 26;  // b and z
  localparam int unsigned COEF_W = 23;  // r, g, rho, s
  localparam int unsigned SUB_GUARD = 4;  // extra fraction bits of b, r and z in the substitution
  localparam int unsigned SUB_FRAC = DET_FRAC + SUB_GUARD;
  localparam int unsigned SUB_W = Z_W + SUB_GUARD;
  localparam int unsigned SUB_R_W = COEF_W + SUB_GUARD;
  localparam int unsigned RINV_W = 20;  // 1 / r_ii mantissa, U1.19
  localparam int unsigned RINV_EXP_W = 7;
  localparam int unsigned T_W = 32;
  localparam int unsigned E_W = 24;
  localparam int unsigned D_FRAC = 24;
  localparam int unsigned MU_W = 32;
  localparam int unsigned D_W = 40;
  localparam int unsigned LEVEL_W = 4;  // signed odd level in grid units
  localparam int unsigned K_FRAC = 18;
  localparam int unsigned Q_FRAC = 36;

  // PRIOR FORMATS
  localparam int unsigned PRIOR_SLOTS = 6;  // 2c bits of a 64-QAM stream
  localparam int unsigned PRIOR_AXIS_BITS = 3;
  localparam int unsigned F_W = P_W + R_LS_W - 1;  // f = lambda_D R_ls, below 2^60
  localparam int unsigned A_W = 40;
  localparam int unsigned A_SHIFT = 24;
  localparam int unsigned DP_W = 46;  // D plus the prior terms

  // Scale constants by bits per axis, index 0 unused
  localparam logic [17:0] K_MOD[4] = '{18'd0, 18'd185364, 18'd82897, 18'd40450};
  localparam logic [35:0] Q_MOD[4] = '{36'd0, 36'd34359738368, 36'd6871947674, 36'd1636178018};

  // TYPES
  typedef logic signed [Z_W-1:0] z_comp_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [D_W-1:0] metric_t;
  typedef logic signed [DP_W-1:0] aug_metric_t;
  typedef logic [PRIOR_SLOTS-1:0][LLR_W-1:0] slot_prior_t;  // record order, I bits MSB first, then Q

  typedef struct packed {
    z_comp_t im;
    z_comp_t re;
  } z_cplx_t;

  typedef struct packed {
    coef_t im;
    coef_t re;
  } coef_cplx_t;

  typedef logic signed [SUB_W-1:0] sub_comp_t;
  typedef logic signed [SUB_R_W-1:0] sub_r_t;

  typedef struct packed {
    sub_comp_t im;
    sub_comp_t re;
  } sub_cplx_t;

  typedef struct packed {
    sub_r_t im;
    sub_r_t re;
  } sub_r_cplx_t;

  // 1 / r_ii = mant x 2^(exp - 19)
  typedef struct packed {
    logic signed [RINV_EXP_W-1:0] exp;
    logic [RINV_W-1:0]            mant;
  } rinv_t;

  typedef struct packed {
    logic signed [LEVEL_W-1:0] q;
    logic signed [LEVEL_W-1:0] i;
  } point_t;

  // One rotation's stored factor, as in the state layout
  typedef struct packed {
    logic [OFF_PAIRS-1:0][2*R_MANT_W-1:0]              r_off;  // {imag, real} Q1.19
    logic [LAYERS-1:0][R_MANT_W-1:0]                   r_diag;
    logic signed [R_EXP_W-1:0]                         r_exp;
    logic [LAYERS-1:0][LAYER_IDX_W-1:0]                perm;  // stream of layer i
  } rot_state_t;

  // One rotation leaving the front end
  typedef struct packed {
    logic [LAYERS-1:0][LAYER_IDX_W-1:0]  perm;  // stream of layer i
    slot_prior_t [LAYERS-1:0]            prior;  // L_A of the layer's stream, zero on unused layers
    logic [F_W-1:0]                      prior_scale;  // f, 48 fraction bits
    logic [1:0]                          rot;
    logic                                last_rot;
    logic [LAYERS-1:0]                   layer_used;
    logic [LAYERS-1:0][QAM_W-1:0]        layer_qam;
    z_cplx_t [LAYERS-1:0]                z;
    coef_t [LAYERS-1:0]                  g;
    coef_t [LAYERS-1:0]                  s;
    coef_cplx_t [OFF_PAIRS-1:0]          rho;
    logic [LAYERS-1:0][MU_W-1:0]         mu;
    ufloat_t                             lambda_inv;
    logic                                ill;
  } rot_t;

  // round(2^22 / ls) for every U4.4 scale, 0 at ls = 0
  // INDEX HELPERS
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * LAYERS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  function automatic int unsigned rot_block_base(input int unsigned num_rx, input int unsigned r);
    return 128 * num_rx + 24 + ROT_BLOCK_W * r;
  endfunction

  function automatic int unsigned row_block_base(input int unsigned num_rx, input int unsigned k);
    return k * (32 * num_rx + 6);
  endfunction

  // Rotations of a vector: one per stream, or in pair mode one per soft pair
  function automatic logic [STREAM_CNT_W-1:0] rotations_made(
      input logic pair, input logic [STREAM_CNT_W-1:0] num_streams);
    if (!pair) return num_streams;
    if (num_streams > STREAM_CNT_W'(2)) return STREAM_CNT_W'(PAIR_ROTATIONS);
    return STREAM_CNT_W'(1);
  endfunction

  // Layer order of pair rotation rot (DRSD pair mode, "Pairs and layers"). order holds the used
  // streams strongest first.
  function automatic logic [LAYERS-1:0][LAYER_IDX_W-1:0] pair_layer_perm(
      input logic [LAYERS-1:0][LAYER_IDX_W-1:0] order, input logic [STREAM_CNT_W-1:0] num_streams,
      input logic rot);
    logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm;
    case (num_streams)
      STREAM_CNT_W'(4): begin
        if (!rot) perm = {order[0], order[3], order[1], order[2]};
        else perm = {order[1], order[2], order[0], order[3]};
      end
      STREAM_CNT_W'(3): begin
        if (!rot) perm = {order[0], order[2], order[1], 2'd3};
        else perm = {order[2], order[1], order[0], 2'd3};
      end
      default: perm = {order[0], order[1], 2'd3, 2'd2};
    endcase
    return perm;
  endfunction

  function automatic int unsigned sc_fields_base(input int unsigned num_rx);
    return rot_block_base(num_rx, ROTATIONS);
  endfunction

endpackage
