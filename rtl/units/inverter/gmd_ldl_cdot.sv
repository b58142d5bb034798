// Rounded complex sum of a base and the products a_t b_t or a_t conj(b_t).
module gmd_ldl_cdot #(
    parameter int unsigned TERMS     = 1,     // at least one
    parameter int unsigned A_W       = 40,
    parameter int unsigned B_W       = 40,
    parameter int unsigned OUT_W     = 40,
    parameter int unsigned FRAC      = 22,
    parameter bit          NEGATE    = 1'b0,  // -(base + sum) instead of base + sum
    parameter bit          CONJ_B    = 1'b0,
    parameter bit          REAL_ONLY = 1'b0   // imaginary part returned as zero
) (
    input logic clk,
    input logic signed [1:0][A_W-1:0] base,  // {imag, real}, at the product inputs
    input logic signed [TERMS-1:0][1:0][A_W-1:0] a,
    input logic signed [TERMS-1:0][1:0][B_W-1:0] b,
    output logic signed [1:0][OUT_W-1:0] result  // five cycles after the inputs
);

  localparam int unsigned PROD_W = A_W + B_W;
  localparam int unsigned SUM_W = PROD_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t OUT_MAX = (sum_t'(1) <<< (OUT_W - 1)) - sum_t'(1);
  localparam sum_t OUT_MIN = -(sum_t'(1) <<< (OUT_W - 1));
  localparam sum_t HALF = sum_t'(1) <<< (FRAC - 1);

  // BASE
  logic signed [1:0][A_W-1:0] base_d;

  gmd_ldl_delay #(
      .W    (2 * A_W),
      .DEPTH(3)
  ) u_base_delay (
      .clk     (clk),
      .in_data (base),
      .out_data(base_d)
  );

  // PRODUCTS
  logic signed [TERMS-1:0][3:0][PROD_W-1:0] part;  // rr, ri, ii, ir

  for (genvar t = 0; t < TERMS; t++) begin : g_term
    gmd_ldl_cmul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_cmul (
        .clk (clk),
        .a   (a[t]),
        .b   (b[t]),
        .part(part[t])
    );
  end

  // SUM AND ROUND
  // The complex sums of the products go straight into the rounded sum, which wins back the
  // cycle of the operand registers inside the multipliers.
  sum_t [1:0] total;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      sum_t acc;
      acc = '0;
      for (int t = 0; t < TERMS; t++) begin
        if (c == 0) begin
          acc += sum_t'($signed(part[t][0]));
          if (CONJ_B) acc += sum_t'($signed(part[t][2]));
          else acc -= sum_t'($signed(part[t][2]));
        end else begin
          acc += sum_t'($signed(part[t][3]));
          if (CONJ_B) acc -= sum_t'($signed(part[t][1]));
          else acc += sum_t'($signed(part[t][1]));
        end
      end
      if (NEGATE) total[c] <= HALF - (sum_t'($signed(base_d[c])) <<< FRAC) - acc;
      else total[c] <= (sum_t'($signed(base_d[c])) <<< FRAC) + HALF + acc;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_out
    sum_t shifted;

    assign shifted = total[c] >>> FRAC;

    always_ff @(posedge clk) begin
      if (REAL_ONLY && c == 1) result[c] <= '0;
      else if (shifted > OUT_MAX) result[c] <= OUT_W'(OUT_MAX);
      else if (shifted < OUT_MIN) result[c] <= OUT_W'(OUT_MIN);
      else result[c] <= OUT_W'(shifted);
    end
  end

endmodule
