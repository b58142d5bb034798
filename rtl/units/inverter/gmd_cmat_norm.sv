// Block normalization of integer components to mantissas with one shared exponent.
module gmd_cmat_norm
  import gmd_inv_pkg::*;
#(
    parameter int unsigned N      = 32,
    parameter int unsigned IN_W   = PROD_W,
    parameter int unsigned OUT_W  = 24,
    parameter int unsigned TARGET = 22,      // bit length of the largest output mantissa
    parameter int unsigned X_W    = 8,
    parameter int signed   X_MIN  = -128,
    parameter int signed   X_MAX  = 127,
    parameter int signed   X_ZERO = -128
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_en,
    input  logic        [  N-1:0][ IN_W-1:0] in_comp,    // signed
    input  weight_t                          in_weight,  // value = comp x 2^in_weight
    output logic                             out_en,
    output logic        [  N-1:0][OUT_W-1:0] out_mant,   // signed
    output logic signed [X_W-1:0]            out_x
);

  localparam int unsigned LEN_W = $clog2(IN_W + 1);
  localparam int unsigned WIDE_W = IN_W + TARGET + 2;
  localparam int signed OUT_MAX = 2 ** (OUT_W - 1) - 1;

  // STAGE 1: MAGNITUDE AND BIT LENGTH
  logic [ IN_W-1:0] magnitude_or;
  logic             any_set;
  logic [LEN_W-1:0] length;

  always_comb begin
    magnitude_or = '0;
    any_set = 1'b0;
    for (int unsigned n = 0; n < N; n++) begin
      magnitude_or |= in_comp[n][IN_W-1] ? ~in_comp[n] : in_comp[n];
      any_set |= |in_comp[n];
    end
    length = '0;
    for (int unsigned b = 0; b < IN_W; b++) begin
      if (magnitude_or[b]) length = LEN_W'(b + 1);
    end
  end

  logic    [    N-1:0][IN_W-1:0] comp_q;
  weight_t                       weight_q;
  logic    [LEN_W-1:0]           length_q;
  logic                          nonzero_q;
  logic                          en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) en_q <= 1'b0;
    else en_q <= in_en;
  end

  always_ff @(posedge clk) begin
    if (in_en) begin
      comp_q    <= in_comp;
      weight_q  <= in_weight;
      length_q  <= length;
      nonzero_q <= any_set;
    end
  end

  // STAGE 2: SHIFT, ROUND, EXPONENT
  // Shifting c x 2^TARGET right by length - 1 keeps one bit below the result for the rounding.
  logic [N-1:0][OUT_W-1:0] mant;
  logic signed [X_W-1:0] x;

  always_comb begin
    int signed exponent;
    logic signed [WIDE_W-1:0] scaled;
    logic signed [WIDE_W-1:0] halved;
    logic signed [WIDE_W-1:0] rounded;
    for (int unsigned n = 0; n < N; n++) begin
      scaled = WIDE_W'($signed(comp_q[n])) <<< TARGET;
      if (length_q == '0) halved = scaled <<< 1;
      else halved = scaled >>> (length_q - 1'b1);
      rounded = (halved + WIDE_W'(1)) >>> 1;
      if (rounded > WIDE_W'(OUT_MAX)) mant[n] = OUT_W'(OUT_MAX);
      else mant[n] = rounded[OUT_W-1:0];
    end
    exponent = int'(weight_q) + int'(length_q);
    if (!nonzero_q) x = X_W'(X_ZERO);
    else if (exponent < X_MIN) x = X_W'(X_MIN);
    else if (exponent > X_MAX) x = X_W'(X_MAX);
    else x = X_W'(exponent);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_en <= 1'b0;
    else out_en <= en_q;
  end

  always_ff @(posedge clk) begin
    if (en_q) begin
      out_mant <= mant;
      out_x    <= x;
    end
  end

endmodule
