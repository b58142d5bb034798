// Fraction-free elimination of one pivot with block renormalization.
module gmd_ldl_elim
  import gmd_ldl_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic                      clk,
    input  s_cplx_t     [ENTRIES-1:0] s_in,            // S^(J)
    input  logic        [  LAM_W-1:0] lambda_in,
    input  logic        [     GW-1:0] gamma_mant_in,
    input  logic signed [     EW-1:0] gamma_exp_in,
    input  logic        [    P_W-1:0] pivot,           // one cycle after s_in
    output s_cplx_t     [ENTRIES-1:0] s_out,           // S^(J+1), six cycles after s_in
    output logic        [  LAM_W-1:0] lambda_out,
    output logic        [     GW-1:0] gamma_mant_out,
    output logic signed [     EW-1:0] gamma_exp_out
);

  localparam int unsigned M_W = S_W + S_W;
  localparam int unsigned PL_W = P_W + LAM_W;
  localparam int unsigned PG_W = P_W + GW;
  localparam int unsigned WIDE_W = 128;

  typedef logic signed [M_W-1:0] m_comp_t;
  typedef logic signed [R_W-1:0] r_comp_t;

  localparam r_comp_t R_ONE = 1;

  // ALIGN TO THE PIVOT
  s_cplx_t     [ENTRIES-1:0] s_q;
  logic        [  LAM_W-1:0] lambda_q;
  logic        [     GW-1:0] gamma_mant_q;
  logic signed [     EW-1:0] gamma_exp_q;

  always_ff @(posedge clk) begin
    s_q          <= s_in;
    lambda_q     <= lambda_in;
    gamma_mant_q <= gamma_mant_in;
    gamma_exp_q  <= gamma_exp_in;
  end

  // TRAILING ENTRIES
  logic [ENTRIES-1:0][R_W-1:0] magnitude;
  logic signed [SHIFT_W:0] sigma;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int I = row_of(e);
    localparam int K = col_of(e);

    if (I > int'(J)) begin : g_trail
      localparam int JI = entry(J, I);
      localparam int JK = entry(J, K);

      m_comp_t [1:0] pivot_s;
      m_comp_t [3:0] cross_part;  // rr, ri, ii, ir of s_Ji and s_Jk
      r_comp_t [1:0] r_sum;
      r_comp_t [1:0] r_q;

      for (genvar c = 0; c < 2; c++) begin : g_part
        gmd_ldl_mul #(
            .A_W(S_W),
            .B_W(S_W)
        ) u_mul_pivot (
            .clk    (clk),
            .a      ($signed({1'b0, pivot})),
            .b      (s_q[e][c]),
            .product(pivot_s[c])
        );
      end

      for (genvar c = 0; c < 4; c++) begin : g_cross
        gmd_ldl_mul #(
            .A_W(S_W),
            .B_W(S_W)
        ) u_mul_cross (
            .clk    (clk),
            .a      (s_q[JI][c/2]),
            .b      (s_q[JK][(c==1||c==2)?1 : 0]),
            .product(cross_part[c])
        );
      end

      // p s - conj(s_Ji) s_Jk
      always_ff @(posedge clk) begin
        r_sum[0] <= R_W'(pivot_s[0]) - R_W'(cross_part[0]) - R_W'(cross_part[2]);
        r_sum[1] <= R_W'(pivot_s[1]) - R_W'(cross_part[1]) + R_W'(cross_part[3]);
        r_q      <= r_sum;
      end

      assign magnitude[e] = (r_sum[0][R_W-1] ? ~r_sum[0] : r_sum[0])
          | (r_sum[1][R_W-1] ? ~r_sum[1] : r_sum[1]);

      for (genvar c = 0; c < 2; c++) begin : g_norm
        always_ff @(posedge clk) begin
          if (sigma > 0) s_out[e][c] <= S_W'(((r_q[c] >>> (sigma - 1)) + R_ONE) >>> 1);
          else s_out[e][c] <= S_W'(r_q[c] <<< (-sigma));
        end
      end
    end else begin : g_done
      assign magnitude[e] = '0;
      assign s_out[e] = '0;
    end
  end

  // SCALARS
  // The top two product bits are always zero because both operands are unsigned.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PL_W+1:0] pivot_lambda;
  logic signed [PG_W+1:0] pivot_gamma;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  EW-1:0] gamma_exp_d;

  gmd_ldl_mul #(
      .A_W(P_W + 1),
      .B_W(LAM_W + 1)
  ) u_mul_lambda (
      .clk    (clk),
      .a      ($signed({1'b0, pivot})),
      .b      ($signed({1'b0, lambda_q})),
      .product(pivot_lambda)
  );

  gmd_ldl_mul #(
      .A_W(P_W + 1),
      .B_W(GW + 1)
  ) u_mul_gamma (
      .clk    (clk),
      .a      ($signed({1'b0, pivot})),
      .b      ($signed({1'b0, gamma_mant_q})),
      .product(pivot_gamma)
  );

  gmd_ldl_delay #(
      .W    (EW),
      .DEPTH(2)
  ) u_gamma_exp_delay (
      .clk     (clk),
      .in_data (gamma_exp_q),
      .out_data(gamma_exp_d)
  );

  // PRODUCT LENGTHS
  logic        [   PL_W-1:0] lambda_prod;
  logic        [   PL_W-1:0] lambda_prod_q;
  logic        [   PG_W-1:0] gamma_prod;
  logic        [SHIFT_W-1:0] gamma_len;
  logic signed [     EW-1:0] gamma_exp_r;
  logic        [     GW-1:0] gamma_mant_r;
  logic signed [     EW-1:0] gamma_exp_n;
  logic        [    R_W-1:0] magnitude_or;

  always_comb begin
    magnitude_or = R_W'(lambda_prod);
    for (int e = 0; e < ENTRIES; e++) magnitude_or |= magnitude[e];
  end

  always_ff @(posedge clk) begin
    lambda_prod   <= PL_W'(pivot_lambda);
    gamma_prod    <= PG_W'(pivot_gamma);
    gamma_len     <= bitlen(WIDE_W'(PG_W'(pivot_gamma)));
    gamma_exp_r   <= gamma_exp_d;

    lambda_prod_q <= lambda_prod;
    if (magnitude_or == '0) sigma <= '0;
    else sigma <= $signed({1'b0, bitlen(WIDE_W'(magnitude_or))}) - (SHIFT_W + 1)'(S_NORM);
    gamma_mant_r <= GW'(gamma_prod >> (gamma_len - SHIFT_W'(GW)));
    gamma_exp_n  <= gamma_exp_r + EW'(gamma_len) - EW'(GW);
  end

  // RENORMALIZED SCALARS
  // Lambda takes part in the block exponent, so it stays within 2^S_NORM and needs no saturation.
  logic [WIDE_W-1:0] lambda_wide;
  logic [ LAM_W-1:0] lambda_shifted;

  assign lambda_wide = WIDE_W'(lambda_prod_q);

  always_comb begin
    if (sigma > 0) lambda_shifted = LAM_W'(((lambda_wide >> (sigma - 1)) + 1'b1) >> 1);
    else lambda_shifted = LAM_W'(lambda_wide << (-sigma));
  end

  always_ff @(posedge clk) begin
    lambda_out     <= lambda_shifted;
    gamma_mant_out <= gamma_mant_r;
    gamma_exp_out  <= gamma_exp_n - EW'(sigma);
  end

endmodule
