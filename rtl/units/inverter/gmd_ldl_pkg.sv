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

  // REQUEST SPACING
  // Every shared multiplier serves one request within SPACING consecutive cycles, and a
  // value handed between units stays put for SPACING cycles, so no buffer is needed.
  localparam int unsigned SPACING = 4;

  // STAGE OFFSETS FROM THE REQUEST REGISTER
  localparam int unsigned ELIM_DEPTH = 5;  // pivot, product, sum, exponent, rounding
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned ROW_Y = RECIP_LATENCY + 2;  // pivot reciprocal after S^(j)
  localparam int unsigned CDOT_LATENCY = 5;
  localparam int unsigned VDV_LATENCY = 12;  // first column of V D^-1 to all of z

  // Product slots of elimination step j, at most SPACING - 1 because the pivot takes a cycle
  function automatic int unsigned elim_slots(input int unsigned j);
    return (j + 2 < DIM) ? SPACING - 1 : 1;
  endfunction

  // Stage of S^(j)
  function automatic int unsigned step_at(input int unsigned j);
    int unsigned at;
    at = 0;
    for (int unsigned i = 0; i < j; i++) at += elim_slots(i) + ELIM_DEPTH;
    return at;
  endfunction

  // Stage of u_jk, k > j, and of delta_j, each held for SPACING cycles
  function automatic int unsigned u_at(input int unsigned j, input int unsigned k);
    return step_at(j) + ROW_Y + 3 + k - j;
  endfunction

  function automatic int unsigned delta_at(input int unsigned j);
    return step_at(j) + ROW_Y + 3 + DIM - 1 - j;
  endfunction

  function automatic int unsigned max3(input int unsigned a, input int unsigned b,
                                       input int unsigned c);
    int unsigned m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  localparam int unsigned V01_AT = u_at(0, 1) + 1;
  localparam int unsigned V12_AT = u_at(1, 2) + 1;
  localparam int unsigned V23_AT = u_at(2, 3) + 1;
  localparam int unsigned V02_IN = max3(u_at(0, 2), u_at(1, 2), V01_AT);
  localparam int unsigned V02_AT = V02_IN + CDOT_LATENCY;
  localparam int unsigned U3_AT = max3(u_at(0, 3), u_at(1, 3), u_at(2, 3));
  localparam int unsigned V3_IN = max3(U3_AT, V02_AT, max3(V01_AT, V12_AT, 0));
  localparam int unsigned VDV_IN = max3(V3_IN + CDOT_LATENCY, V23_AT, delta_at(DIM - 1));
  localparam int unsigned Z_DONE = VDV_IN + VDV_LATENCY;
  localparam int unsigned CORE_LATENCY = Z_DONE + 3;

  // POST-PROCESSING
  localparam int unsigned POST_LANES = 2;  // streams per cycle
  localparam int unsigned POST_LATENCY = 24;  // gmd_inv_post, input to output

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

  // Entries below row j of the working matrix, and the n-th of them in row-major order
  function automatic int unsigned trail_count(input int unsigned j);
    return (DIM - 1 - j) * (DIM - j) / 2;
  endfunction

  function automatic int trail_entry(input int unsigned j, input int unsigned n);
    int unsigned seen;
    int found;
    seen  = 0;
    found = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (row_of(e) > int'(j)) begin
        if (seen == n) found = e;
        seen++;
      end
    end
    return found;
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
