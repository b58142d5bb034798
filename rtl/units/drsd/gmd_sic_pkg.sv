// Widths, shared tables and latency of the SIC lane array.
package gmd_sic_pkg;
  import gmd_drsd_pkg::*;

  // TIMING
  localparam int unsigned LAYER_STEP = 3;  // cycles from one layer's t to the next one's
  localparam int unsigned SOFT_CYCLE = 2;  // candidate and z reach the soft layer
  localparam int unsigned LAYER_SPAN = 6;  // cycles from a layer's inputs to its running D
  localparam int unsigned SIC_LATENCY = SOFT_CYCLE + LAYER_STEP * (LAYERS - 1) + LAYER_SPAN;

  // TABLE SHAPES
  localparam int unsigned ODD_LEVELS = 8;  // -7 to 7, entry level[3:1]
  localparam int unsigned MAGNITUDES = 4;  // 1, 3, 5, 7
  localparam int unsigned THRESHOLDS = 7;  // s v for v = -6, -4, .., 6
  localparam int unsigned COUNT_W = 3;  // thresholds reached

  // WIDTHS
  localparam int unsigned MULT_W = COEF_W + 3;  // coefficient times a level
  localparam int unsigned CPROD_W = MULT_W + 1;  // component of a complex product
  localparam int unsigned MU_MULT_W = MU_W + 6;  // mu times 49
  localparam int unsigned MU_SUM_W = MU_MULT_W + 1;
  localparam int unsigned SQ_W = 2 * E_W;  // e_I^2 + e_Q^2 with the rounding constant
  localparam int unsigned SQ_SHIFT = 2 * DET_FRAC - D_FRAC;
  localparam int unsigned PRIOR_ENTRY_W = A_W + 2;  // up to three A per axis
  localparam int unsigned PRIOR_PAIR_W = PRIOR_ENTRY_W + 1;
  localparam int unsigned PRIOR_BUILD = 5;  // cycles from L_A and f to a prior table

  typedef logic signed [MULT_W-1:0] mult_t;
  typedef logic signed [T_W-1:0] t_comp_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [MU_MULT_W-1:0] mu_mult_t;

  typedef mult_t [ODD_LEVELS-1:0] mult_table_t;  // coefficient times every odd level
  typedef mu_mult_t [MAGNITUDES-1:0] mu_table_t;  // mu times 1, 9, 25, 49
  typedef mult_t [THRESHOLDS-1:0] thr_table_t;

  typedef struct packed {
    mult_table_t im;
    mult_table_t re;
  } cmult_table_t;

  typedef struct packed {
    t_comp_t im;
    t_comp_t re;
  } t_cplx_t;

  // Prior term of every odd level of one axis, entry level[3:1] like the product tables
  typedef logic signed [PRIOR_ENTRY_W-1:0] prior_entry_t;
  typedef prior_entry_t [ODD_LEVELS-1:0] prior_axis_t;

  typedef struct packed {
    prior_axis_t im;
    prior_axis_t re;
  } prior_table_t;

  // Slicer setup of one hard layer
  typedef struct packed {
    logic                  used;
    logic [THRESHOLDS-1:0] enable;
    logic [COUNT_W-1:0]    offset;  // 2^c - 1
    thr_table_t            thr;
  } slicer_t;

  // Cycle in which layer i takes its level, its tables and its partial sums
  function automatic int unsigned layer_cycle(input int unsigned layer);
    return SOFT_CYCLE + LAYER_STEP * (LAYERS - 1 - layer);
  endfunction

  // LEVEL HELPERS
  function automatic mult_t level_product(input mult_table_t table_in, input level_t level);
    if (level == '0) return '0;
    return table_in[level[3:1]];
  endfunction

  function automatic mu_mult_t level_square(input mu_table_t table_in, input level_t level);
    logic [1:0] index;
    if (level == '0) return '0;
    index = level[LEVEL_W-1] ? ~level[2:1] : level[2:1];
    return table_in[index];
  endfunction

  function automatic prior_entry_t level_prior(input prior_axis_t table_in, input level_t level);
    if (level == '0) return '0;
    return table_in[level[3:1]];
  endfunction

  function automatic mult_table_t odd_multiples(input coef_t value);
    mult_t one;
    mult_table_t table_out;
    one = MULT_W'(value);
    table_out[0] = one;
    table_out[1] = (one <<< 1) + one;
    table_out[2] = (one <<< 2) + one;
    table_out[3] = (one <<< 3) - one;
    table_out[4] = one - (one <<< 3);
    table_out[5] = -(one <<< 2) - one;
    table_out[6] = -(one <<< 1) - one;
    table_out[7] = -one;
    return table_out;
  endfunction

  function automatic mu_table_t square_multiples(input logic [MU_W-1:0] mu);
    mu_mult_t  one;
    mu_table_t table_out;
    one = MU_MULT_W'(mu);
    table_out[0] = one;
    table_out[1] = (one << 3) + one;
    table_out[2] = (one << 4) + (one << 3) + one;
    table_out[3] = (one << 5) + (one << 4) + one;
    return table_out;
  endfunction

  // SLICING
  function automatic slicer_t slicer_setup(input coef_t s, input logic [2:0] qam, input logic used);
    mult_t   one;
    mult_t   two;
    mult_t   four;
    slicer_t setup;
    one = MULT_W'(s);
    two = one <<< 1;
    four = one <<< 2;
    setup.thr[0] = -four - two;
    setup.thr[1] = -four;
    setup.thr[2] = -two;
    setup.thr[3] = '0;
    setup.thr[4] = two;
    setup.thr[5] = four;
    setup.thr[6] = four + two;
    setup.used = used;
    case (qam)
      3'd1: begin
        setup.enable = 7'b0001000;
        setup.offset = 3'd1;
      end
      3'd2: begin
        setup.enable = 7'b0011100;
        setup.offset = 3'd3;
      end
      default: begin
        setup.enable = 7'b1111111;
        setup.offset = 3'd7;
      end
    endcase
    return setup;
  endfunction

  // Level 2 m - (2^c - 1), with m the enabled thresholds that t reaches
  function automatic level_t slice_axis(input t_comp_t t, input slicer_t setup);
    logic [COUNT_W:0] twice;
    twice = '0;
    if (!setup.used) return '0;
    for (int k = 0; k < THRESHOLDS; k++) begin
      if (setup.enable[k] && t >= T_W'($signed(setup.thr[k]))) twice += (COUNT_W + 1)'(2);
    end
    return level_t'(twice - (COUNT_W + 1)'(setup.offset));
  endfunction

endpackage
