// Word lengths, stage offsets and helpers of the LDL^H core.
package gmd_ldl_pkg;

  import gmd_pkg::INV_MANT_W;
  import gmd_pkg::INV_EXP_W;

  // WORD LENGTHS
  localparam int unsigned MW = INV_MANT_W;
  localparam int unsigned XW = INV_EXP_W;
  localparam int unsigned S_W = 32;  // working matrix component
  localparam int unsigned S_NORM = S_W - 2;  // bit length after each elimination
  localparam int unsigned R_W = 2 * S_W;  // elimination product p S - s* s
  localparam int unsigned P_W = S_W - 1;  // pivot, unsigned, at most 2^S_NORM
  localparam int unsigned LAM_W = P_W;  // working lambda, normalized with the matrix
  localparam int unsigned RW = 26;  // pivot reciprocal, U1.25
  localparam int unsigned GW = 25;  // scale mantissa
  localparam int unsigned DW = 25;  // pivot reciprocal mantissa
  localparam int unsigned VW = 40;  // U and V components
  localparam int unsigned VF = 22;  // U and V fraction bits
  localparam int unsigned ZW = 36;  // inverse components
  localparam int unsigned ZH = 10;  // inverse headroom
  localparam int unsigned ZT = ZW - 2 - ZH;
  localparam int unsigned EW = 12;  // internal signed exponents
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned OUT_NORM = 22;  // response bit length, as in the inverter

  // MATRIX LAYOUT
  localparam int unsigned DIM = 4;
  localparam int unsigned ENTRIES = DIM * (DIM + 1) / 2;

  // STAGE OFFSETS FROM THE REQUEST REGISTER
  localparam int unsigned STEP_CYCLES = 6;  // S^(j) at STEP_CYCLES j
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned ROW_U_OFFSET = 19;  // u of row j at STEP_CYCLES j + 19
  localparam int unsigned ROW_D_OFFSET = 18;  // delta of row j at STEP_CYCLES j + 18
  localparam int unsigned V_LATENCY = 5;
  localparam int unsigned A_START = 36;  // every V and delta available
  localparam int unsigned Z_LATENCY = 5;
  localparam int unsigned CORE_LATENCY = 48;

  // POST-PROCESSING
  localparam int unsigned POST_LATENCY = 22;  // gmd_inv_post, input to output

  typedef logic signed [EW-1:0] exp_t;
  typedef logic signed [S_W-1:0] s_comp_t;
  typedef s_comp_t [1:0] s_cplx_t;  // {imag, real}
  typedef logic signed [VW-1:0] v_comp_t;
  typedef v_comp_t [1:0] v_cplx_t;
  typedef logic signed [ZW-1:0] z_comp_t;
  typedef z_comp_t [1:0] z_cplx_t;

  // Index of entry (i, k), i <= k, in the row-major upper triangle.
  function automatic int entry(input int i, input int k);
    return i * DIM - (i * (i - 1)) / 2 + (k - i);
  endfunction

  function automatic int row_of(input int e);
    int row;
    row = 0;
    for (int i = 1; i < DIM; i++) begin
      if (e >= entry(i, i)) row = i;
    end
    return row;
  endfunction

  function automatic int col_of(input int e);
    return e - entry(row_of(e), row_of(e)) + row_of(e);
  endfunction

  function automatic logic [SHIFT_W-1:0] bitlen(input logic [127:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int b = 0; b < 128; b++) begin
      if (value[b]) length = SHIFT_W'(b + 1);
    end
    return length;
  endfunction

endpackage
