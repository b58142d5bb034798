// Fraction-free elimination of one pivot, time-shared over the trailing entries.
module gmd_ldl_elim
  import gmd_ldl_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,           // first product slot, one cycle after s_in
    input  s_cplx_t     [ENTRIES-1:0] s_in,            // S^(J), held for SPACING cycles
    input  logic        [  LAM_W-1:0] lambda_in,       // with s_in
    input  logic        [     GW-1:0] gamma_mant_in,
    input  logic signed [     EW-1:0] gamma_exp_in,
    input  logic        [    P_W-1:0] pivot,           // from start on
    output s_cplx_t     [ENTRIES-1:0] s_out,           // S^(J+1), SLOTS + 4 cycles after start
    output logic        [  LAM_W-1:0] lambda_out,
    output logic        [     GW-1:0] gamma_mant_out,
    output logic signed [     EW-1:0] gamma_exp_out
);

  localparam int unsigned SLOTS = elim_slots(J);
  localparam int unsigned TRAIL = trail_count(J);
  localparam int unsigned LANES = (TRAIL + SLOTS - 1) / SLOTS;
  localparam int unsigned M_W = S_W + S_W;
  localparam int unsigned PL_W = P_W + LAM_W;
  localparam int unsigned PG_W = P_W + GW;
  localparam int unsigned WIDE_W = 128;
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned LAST = SLOTS + MUL_LATENCY;

  typedef logic signed [M_W-1:0] m_comp_t;
  typedef logic signed [R_W-1:0] r_comp_t;

  // SLOT TIMING
  logic [LAST:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) slot[LAST:1] <= '0;
    else slot[LAST:1] <= slot[LAST-1:0];
  end

  assign slot[0] = start;

  // TRAILING ENTRIES, LANES PER SLOT
  r_comp_t [LANES-1:0][1:0] r_sum;
  logic    [LANES-1:0][R_W-1:0] lane_magnitude;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    s_cplx_t [SLOTS-1:0] operand_at;
    s_cplx_t [SLOTS-1:0] row_i_at;
    s_cplx_t [SLOTS-1:0] row_k_at;
    s_cplx_t             operand;
    s_cplx_t             row_i;  // s_Ji
    s_cplx_t             row_k;  // s_Jk
    m_comp_t [      1:0] pivot_s;
    m_comp_t [      3:0] cross_part;  // rr, ri, ii, ir of s_Ji and s_Jk

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      localparam int E = trail_entry(J, s * LANES + l);

      assign operand_at[s] = s_in[E];
      assign row_i_at[s]   = s_in[entry(J, row_of(E))];
      assign row_k_at[s]   = s_in[entry(J, col_of(E))];
    end

    always_comb begin
      operand = operand_at[0];
      row_i   = row_i_at[0];
      row_k   = row_k_at[0];
      for (int s = 1; s < int'(SLOTS); s++) begin
        if (slot[s]) begin
          operand = operand_at[s];
          row_i   = row_i_at[s];
          row_k   = row_k_at[s];
        end
      end
    end

    for (genvar c = 0; c < 2; c++) begin : g_part
      gmd_ldl_mul #(
          .A_W    (S_W),
          .B_W    (S_W),
          .IN_REG (1'b1),
          .SPLIT_A(1'b1)
      ) u_mul_pivot (
          .clk    (clk),
          .a      ($signed({1'b0, pivot})),
          .b      (operand[c]),
          .product(pivot_s[c])
      );
    end

    gmd_ldl_cmul #(
        .A_W(S_W),
        .B_W(S_W)
    ) u_cross (
        .clk (clk),
        .a   (row_i),
        .b   (row_k),
        .part(cross_part)
    );

    // p s - conj(s_Ji) s_Jk
    // Summed without a register of its own in the cycle the products arrive, so that the
    // operand registers inside the multipliers add no latency.
    assign r_sum[l][0] = R_W'(pivot_s[0]) - R_W'(cross_part[0]) - R_W'(cross_part[2]);
    assign r_sum[l][1] = R_W'(pivot_s[1]) - R_W'(cross_part[1]) + R_W'(cross_part[3]);

    assign lane_magnitude[l] = (r_sum[l][0][R_W-1] ? ~r_sum[l][0] : r_sum[l][0])
        | (r_sum[l][1][R_W-1] ? ~r_sum[l][1] : r_sum[l][1]);
  end

  // Every lane of every slot carries an entry, so a slot's magnitude is the OR over its lanes.
  logic [R_W-1:0] slot_magnitude;

  always_comb begin
    slot_magnitude = '0;
    for (int l = 0; l < int'(LANES); l++) slot_magnitude |= lane_magnitude[l];
  end

  // COLLECT THE SLOTS
  r_comp_t [TRAIL-1:0][1:0] r_hold;

  for (genvar n = 0; n < TRAIL; n++) begin : g_hold
    always_ff @(posedge clk) begin
      if (slot[n/LANES+MUL_LATENCY]) r_hold[n] <= r_sum[n%LANES];
    end
  end

  logic [R_W-1:0] earlier_magnitude;

  if (SLOTS > 1) begin : g_accumulate
    logic [R_W-1:0] magnitude_acc;

    always_ff @(posedge clk) begin
      if (slot[MUL_LATENCY]) magnitude_acc <= slot_magnitude;
      for (int s = 1; s + 1 < int'(SLOTS); s++) begin
        if (slot[s+MUL_LATENCY]) magnitude_acc <= magnitude_acc | slot_magnitude;
      end
    end

    assign earlier_magnitude = magnitude_acc;
  end else begin : g_single
    assign earlier_magnitude = '0;
  end

  // SCALARS
  // The top two product bits are always zero because both operands are unsigned.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PL_W+1:0] pivot_lambda;
  logic signed [PG_W+1:0] pivot_gamma;
  /* verilator lint_on UNUSEDSIGNAL */

  gmd_ldl_mul #(
      .A_W    (P_W + 1),
      .B_W    (LAM_W + 1),
      .IN_REG (1'b1),
      .SPLIT_A(1'b1)
  ) u_mul_lambda (
      .clk    (clk),
      .a      ($signed({1'b0, pivot})),
      .b      ($signed({1'b0, lambda_in})),
      .product(pivot_lambda)
  );

  gmd_ldl_mul #(
      .A_W    (P_W + 1),
      .B_W    (GW + 1),
      .IN_REG (1'b1),
      .SPLIT_A(1'b1)
  ) u_mul_gamma (
      .clk    (clk),
      .a      ($signed({1'b0, pivot})),
      .b      ($signed({1'b0, gamma_mant_in})),
      .product(pivot_gamma)
  );

  // Both products are valid from slot MUL_LATENCY to MUL_LATENCY + 2, as lambda_in holds
  // until slot 2.
  logic        [   PL_W-1:0] lambda_prod;
  logic        [   PG_W-1:0] gamma_prod;
  logic        [SHIFT_W-1:0] gamma_len;
  logic signed [     EW-1:0] gamma_exp_r;
  logic        [     GW-1:0] gamma_mant_r;
  logic signed [     EW-1:0] gamma_exp_n;

  assign gamma_prod = PG_W'(pivot_gamma);
  assign gamma_len  = bitlen(WIDE_W'(gamma_prod));

  always_ff @(posedge clk) begin
    if (slot[2]) gamma_exp_r <= gamma_exp_in;
    if (slot[MUL_LATENCY]) begin
      lambda_prod  <= PL_W'(pivot_lambda);
      gamma_mant_r <= GW'(gamma_prod >> (gamma_len - SHIFT_W'(GW)));
      gamma_exp_n  <= gamma_exp_r + EW'(gamma_len) - EW'(GW);
    end
  end

  // BLOCK EXPONENT
  logic signed [SHIFT_W:0] sigma;
  logic signed [SHIFT_W:0] sigma_next;
  logic        [  R_W-1:0] magnitude_or;

  assign magnitude_or = R_W'(PL_W'(pivot_lambda)) | earlier_magnitude | slot_magnitude;

  always_comb begin
    if (magnitude_or == '0) sigma_next = '0;
    else sigma_next = $signed({1'b0, bitlen(WIDE_W'(magnitude_or))}) - (SHIFT_W + 1)'(S_NORM);
  end

  always_ff @(posedge clk) begin
    if (slot[SLOTS+MUL_LATENCY-1]) sigma <= sigma_next;
  end

  // ROUNDED OUTPUTS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    if (row_of(e) <= int'(J)) begin : g_done
      assign s_out[e] = '0;
    end
  end

  for (genvar n = 0; n < TRAIL; n++) begin : g_trail
    localparam int E = trail_entry(J, n);

    for (genvar c = 0; c < 2; c++) begin : g_norm
      // Each component shifts by its own decoded copy of sigma, because one register
      // drove the shifters of every trailing entry.
      logic             right;
      logic [SHIFT_W:0] count;

      always_ff @(posedge clk) begin
        if (slot[SLOTS+MUL_LATENCY-1]) begin
          right <= sigma_next > 0;
          count <= (sigma_next > 0) ? (SHIFT_W + 1)'(sigma_next - 1) : (SHIFT_W + 1)'(-sigma_next);
        end
      end

      // The register holds the result one bit short, and its half-step is added after it,
      // because the shift and the increment did not fit in one cycle. A left shift fills the
      // extra bit with zero, so the half-step leaves it exact.
      logic [S_W:0] shifted;

      always_ff @(posedge clk) begin
        if (slot[LAST]) begin
          if (right) shifted <= (S_W + 1)'(r_hold[n][c] >>> count);
          else shifted <= {S_W'(r_hold[n][c] <<< count), 1'b0};
        end
      end

      assign s_out[E][c] = S_W'((shifted + (S_W + 1)'(1)) >> 1);
    end
  end

  // Lambda takes part in the block exponent, so it stays within 2^S_NORM and needs no saturation.
  logic [WIDE_W-1:0] lambda_wide;
  logic [ LAM_W-1:0] lambda_shifted;

  assign lambda_wide = WIDE_W'(lambda_prod);

  always_comb begin
    if (sigma > 0) lambda_shifted = LAM_W'(((lambda_wide >> (sigma - 1)) + 1'b1) >> 1);
    else lambda_shifted = LAM_W'(lambda_wide << (-sigma));
  end

  always_ff @(posedge clk) begin
    if (slot[LAST]) begin
      lambda_out     <= lambda_shifted;
      gamma_mant_out <= gamma_mant_r;
      gamma_exp_out  <= gamma_exp_n - EW'(sigma);
    end
  end

endmodule
