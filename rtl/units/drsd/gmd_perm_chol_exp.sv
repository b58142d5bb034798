// Shared exponent and stored mantissas of one rotation's factor.
module gmd_perm_chol_exp
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_perm_chol_pkg::*;
(
    input logic clk,
    input chol_rows_t in_rows,
    output logic signed [R_EXP_W-1:0] r_exp,  // EXP_LATENCY cycles after in_rows
    output logic [LAYERS-1:0][R_MANT_W-1:0] r_diag,
    output logic [OFF_PAIRS-1:0][2*R_MANT_W-1:0] r_off
);

  localparam int unsigned TRIES = 3;  // exponents E - 1, E and E + 1
  localparam int unsigned LEN_W = $clog2(CHOL_W + 1);
  localparam int unsigned R_SHIFT = CHOL_FRAC - (R_MANT_W - 1);  // rounding shift at exponent 0
  localparam int unsigned ALIGN_SHIFT = R_SHIFT - 2;  // one bit below the rounding at E - 1
  localparam int unsigned WIDE_W = CHOL_W + CHOL_FRAC + 1;
  localparam int unsigned ALIGN_W = R_MANT_W + 5;
  localparam int unsigned DIAG_BASE = R_MANT_W + R_SHIFT;  // bit length that fits at exponent 0
  localparam int unsigned OFF_BASE = R_MANT_W - 1 + R_SHIFT;
  localparam int unsigned COMPS = LAYERS + 2 * OFF_PAIRS;

  typedef logic signed [R_EXP_W:0] exp_t;
  typedef logic signed [ALIGN_W-1:0] t_t;

  function automatic logic [LEN_W-1:0] bitlen(input logic [CHOL_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int b = 0; b < int'(CHOL_W); b++) begin
      if (value[b]) length = LEN_W'(b + 1);
    end
    return length;
  endfunction

  // COMPONENTS, DIAGONAL FIRST
  chol_t [COMPS-1:0] comp;

  for (genvar i = 0; i < LAYERS; i++) begin : g_diag_comp
    assign comp[i] = in_rows.r_diag[i];
  end

  for (genvar m = 0; m < OFF_PAIRS; m++) begin : g_off_comp
    assign comp[LAYERS+2*m]   = in_rows.r_off[m].re;
    assign comp[LAYERS+2*m+1] = in_rows.r_off[m].im;
  end

  // BIT LENGTH EXPONENT
  // E is the smallest exponent at which every truncated mantissa fits. Rounding can push a
  // positive mantissa over and let a negative one in below, so E - 1 to E + 1 are tried.
  logic [CHOL_W-1:0] diag_or;
  logic [CHOL_W-1:0] off_or;
  logic              nonzero;
  exp_t              diag_need;
  exp_t              off_need;

  always_comb begin
    diag_or = '0;
    off_or  = '0;
    nonzero = 1'b0;
    for (int i = 0; i < int'(LAYERS); i++) diag_or |= comp[i];
    for (int c = int'(LAYERS); c < int'(COMPS); c++)
    off_or |= comp[c][CHOL_W-1] ? ~comp[c] : comp[c];
    for (int c = 0; c < int'(COMPS); c++) nonzero |= |comp[c];
  end

  assign diag_need = exp_t'(bitlen(diag_or)) - exp_t'(DIAG_BASE);
  assign off_need  = exp_t'(bitlen(off_or)) - exp_t'(OFF_BASE);

  chol_rows_t work_len;
  exp_t       base_exp;
  logic       len_zero;

  always_ff @(posedge clk) begin
    work_len <= in_rows;
    base_exp <= (diag_need > off_need) ? diag_need : off_need;
    len_zero <= !nonzero;
  end

  // ALIGNMENT
  // t = floor(v x 2^(-3 - E)), one bit below the rounding at exponent E - 1.
  chol_t   [ COMPS-1:0] comp_len;
  t_t      [ COMPS-1:0] align_next;
  t_t      [ COMPS-1:0] aligned;
  exp_t                 aligned_exp;
  logic                 aligned_zero;

  for (genvar i = 0; i < LAYERS; i++) begin : g_diag_len
    assign comp_len[i] = work_len.r_diag[i];
  end

  for (genvar m = 0; m < OFF_PAIRS; m++) begin : g_off_len
    assign comp_len[LAYERS+2*m]   = work_len.r_off[m].re;
    assign comp_len[LAYERS+2*m+1] = work_len.r_off[m].im;
  end

  for (genvar c = 0; c < COMPS; c++) begin : g_align
    logic signed [WIDE_W-1:0] wide;

    if (c < LAYERS) begin : g_unsigned
      assign wide = $signed(WIDE_W'({1'b0, comp_len[c]})) <<< CHOL_FRAC;
    end else begin : g_signed
      assign wide = WIDE_W'(comp_len[c]) <<< CHOL_FRAC;
    end

    assign align_next[c] = t_t'(wide >>> (base_exp + exp_t'(CHOL_FRAC + ALIGN_SHIFT)));
  end

  always_ff @(posedge clk) begin
    aligned      <= align_next;
    aligned_exp  <= base_exp;
    aligned_zero <= len_zero;
  end

  // ROUNDING AT THE THREE EXPONENTS
  localparam t_t DIAG_MAX = t_t'((1 << R_MANT_W) - 1);
  localparam t_t OFF_MAX = t_t'((1 << (R_MANT_W - 1)) - 1);
  localparam t_t OFF_MIN = -t_t'(1 << (R_MANT_W - 1));

  logic    [ TRIES-1:0][COMPS-1:0][R_MANT_W:0] round_next;
  logic    [ TRIES-1:0]                        fits_next;
  logic    [ TRIES-1:0][COMPS-1:0][R_MANT_W:0] mant_try;
  logic    [ TRIES-1:0]                        fits;
  exp_t                                        try_exp;
  logic                                        try_zero;

  always_comb begin
    for (int e = 0; e < int'(TRIES); e++) begin
      fits_next[e] = 1'b1;
      for (int c = 0; c < int'(COMPS); c++) begin
        t_t rounded;
        rounded = ((aligned[c] >>> e) + t_t'(1)) >>> 1;
        round_next[e][c] = (R_MANT_W + 1)'(rounded);
        if (c < int'(LAYERS)) begin
          if (rounded > DIAG_MAX) fits_next[e] = 1'b0;
        end else if (rounded > OFF_MAX || rounded < OFF_MIN) begin
          fits_next[e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    mant_try <= round_next;
    fits     <= fits_next;
    try_exp  <= aligned_exp;
    try_zero <= aligned_zero;
  end

  // CHOICE
  // Every mantissa fits at E + 1, so its flag is not needed.
  logic [1:0] pick;
  logic       unused_last_fit;

  assign unused_last_fit = fits[TRIES-1];

  always_comb begin
    if (fits[0]) pick = 2'd0;
    else if (fits[1]) pick = 2'd1;
    else pick = 2'd2;
  end

  logic [COMPS-1:0][R_MANT_W:0] mant_pick;

  always_comb begin
    case (pick)
      2'd0:    mant_pick = mant_try[0];
      2'd1:    mant_pick = mant_try[1];
      default: mant_pick = mant_try[2];
    endcase
  end

  always_ff @(posedge clk) begin
    r_exp <= try_zero ? R_EXP_MIN : R_EXP_W'(try_exp - exp_t'(1) + exp_t'(pick));
    for (int i = 0; i < int'(LAYERS); i++) r_diag[i] <= R_MANT_W'(mant_pick[i]);
    for (int m = 0; m < int'(OFF_PAIRS); m++) begin
      r_off[m] <= {R_MANT_W'(mant_pick[LAYERS+2*m+1]), R_MANT_W'(mant_pick[LAYERS+2*m])};
    end
  end

endmodule
