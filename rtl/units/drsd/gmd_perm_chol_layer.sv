// One layer step of the permuted Cholesky factorization: pivot, root, row and trailing update.
module gmd_perm_chol_layer
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_perm_chol_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  chol_work_t in_work,
    output chol_work_t out_work  // layer_latency(J) cycles after in_work
);

  localparam logic [P_W-1:0] ONE = P_W'(1) << P_FRAC;
  localparam logic [CHOL_W-1:0] R_ONE = CHOL_W'(1) << CHOL_FRAC;
  localparam acc_t PIVOT_BIAS = acc_t'((1 << (ACC_FRAC - P_FRAC - 1)) - 1);
  localparam int unsigned CMP_W = THRESH_W + 1;
  localparam int unsigned ROOT_EXP = 23;  // 1 / sqrt(d) = root x 2^(shift - 23)
  localparam int unsigned DIAG_SHIFT = P_FRAC + ROOT_EXP - CHOL_FRAC;
  localparam int unsigned OFF_SHIFT = ACC_FRAC + ROOT_EXP - CHOL_FRAC;
  localparam int unsigned DQ_W = P_W + ROOT_W + 2;
  localparam int unsigned NQ_W = ACC_W + ROOT_W + 1;
  localparam int unsigned PROD_W = 2 * CHOL_W;
  localparam chol_t R_MAX = {1'b0, {(CHOL_W - 1) {1'b1}}};
  localparam chol_t R_MIN = {1'b1, {(CHOL_W - 1) {1'b0}}};

  typedef logic signed [NQ_W-1:0] nq_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // PIVOT
  // P_jj - rnd(s_j, 18) is the rounding of P_jj x 2^18 - s_j with ties toward minus infinity.
  chol_work_t                    work_pivot;
  logic signed [PIVOT_RAW_W-1:0] pivot_raw;

  always_ff @(posedge clk) begin
    work_pivot <= in_work;
    pivot_raw  <= PIVOT_RAW_W'((in_work.acc_diag[J] + PIVOT_BIAS) >>> (ACC_FRAC - P_FRAC));
  end

  // CLAMP AND FLAG
  chol_work_t                   work_clamp;
  logic        [       P_W-1:0] pivot;
  logic        [RSQRT_IN_W-1:0] root_in;
  logic        [  THRESH_W-1:0] threshold;
  logic signed [     CMP_W-1:0] pivot_wide;
  logic        [       P_W-1:0] pivot_next;
  logic        [       P_W-5:0] quarter;
  logic                         flagged;

  assign threshold  = THRESH_W'(work_pivot.lambda_d) << work_pivot.ill_shift;
  assign pivot_wide = CMP_W'(pivot_raw);
  assign flagged    = work_pivot.used[J] && pivot_wide < $signed({1'b0, threshold});

  always_comb begin
    if (!work_pivot.used[J]) pivot_next = ONE;
    else if (pivot_wide < $signed(CMP_W'(work_pivot.lambda_d))) pivot_next = work_pivot.lambda_d;
    else pivot_next = P_W'(pivot_raw);
  end

  // The root takes d / 64 as U0.32, which saturates for a pivot of 64 or more.
  assign quarter = pivot_next[P_W-1:4];

  always_ff @(posedge clk) begin
    work_clamp     <= work_pivot;
    work_clamp.ill <= work_pivot.ill || flagged;
    pivot          <= pivot_next;
    if (quarter > (P_W - 4)'({RSQRT_IN_W{1'b1}})) root_in <= '1;
    else if (quarter == '0) root_in <= RSQRT_IN_W'(1);
    else root_in <= RSQRT_IN_W'(quarter);
  end

  // RECIPROCAL SQUARE ROOT
  logic [      ROOT_W-1:0] root;
  logic [ROOT_SHIFT_W-1:0] root_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    root_valid;
  logic [            19:0] root_mant;
  logic                    root_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  gmd_rsqrt #(
      .TAG_W(1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_value (root_in),
      .in_tag   (1'b0),
      .out_valid(root_valid),
      .out_root (root),
      .out_mant (root_mant),
      .out_shift(root_shift),
      .out_tag  (root_tag)
  );

  chol_work_t           work_root;
  logic       [P_W-1:0] pivot_root;

  gmd_ldl_delay #(
      .W    ($bits(chol_work_t) + P_W),
      .DEPTH(RSQRT_LATENCY)
  ) u_root_wait (
      .clk     (clk),
      .in_data ({work_clamp, pivot}),
      .out_data({work_root, pivot_root})
  );

  // ROW PRODUCTS
  logic signed [DQ_W-1:0] diag_product;
  nq_t [LAYERS-1:0][1:0] off_product;

  gmd_ldl_mul #(
      .A_W(P_W + 1),
      .B_W(ROOT_W + 1)
  ) u_mul_diag (
      .clk    (clk),
      .a      ($signed({1'b0, pivot_root})),
      .b      ($signed({1'b0, root})),
      .product(diag_product)
  );

  for (genvar k = 0; k < LAYERS; k++) begin : g_row_mul
    if (k > J) begin : g_off
      for (genvar c = 0; c < 2; c++) begin : g_part
        acc_t operand;
        assign operand = (c == 0) ? work_root.acc_off[pair_index(
            J, k
        )].re : work_root.acc_off[pair_index(
            J, k
        )].im;

        gmd_ldl_mul #(
            .A_W(ACC_W),
            .B_W(ROOT_W + 1)
        ) u_mul_off (
            .clk    (clk),
            .a      (operand),
            .b      ($signed({1'b0, root})),
            .product(off_product[k][c])
        );
      end
    end else begin : g_none
      assign off_product[k] = '0;
    end
  end

  chol_work_t                    work_product;
  logic       [      ROOT_W-1:0] root_product;
  logic       [ROOT_SHIFT_W-1:0] shift_product;

  gmd_ldl_delay #(
      .W    ($bits(chol_work_t) + ROOT_W + ROOT_SHIFT_W),
      .DEPTH(MUL_LATENCY)
  ) u_product_wait (
      .clk     (clk),
      .in_data ({work_root, root, root_shift}),
      .out_data({work_product, root_product, shift_product})
  );

  // ROW ROUNDING
  // Each rounding shifts one bit short, adds one and drops the last bit.
  logic       [  DQ_W-1:0] diag_floor;
  logic       [  DQ_W-1:0] diag_round;
  logic       [ FMANT_W:0] inv_mant;
  chol_cplx_t [LAYERS-1:0] row_off;
  chol_work_t              row_next;
  chol_work_t              work_row;

  assign diag_floor = DQ_W'(diag_product) >> (DIAG_SHIFT - 1 - 32'(shift_product));
  assign diag_round = (diag_floor + 1'b1) >> 1;
  assign inv_mant   = (FMANT_W + 1)'(((ROOT_W + 1)'(root_product) + (ROOT_W + 1)'(16)) >> 5);

  for (genvar k = 0; k < LAYERS; k++) begin : g_row_round
    for (genvar c = 0; c < 2; c++) begin : g_part
      nq_t   part_floor;
      nq_t   part_round;
      chol_t part_sat;

      assign part_floor = off_product[k][c] >>> (OFF_SHIFT - 1 - 32'(shift_product));
      assign part_round = (part_floor + nq_t'(1)) >>> 1;

      always_comb begin
        if (part_round > nq_t'(R_MAX)) part_sat = R_MAX;
        else if (part_round < nq_t'(R_MIN)) part_sat = R_MIN;
        else part_sat = chol_t'(part_round);
      end

      if (c == 0) begin : g_re
        assign row_off[k].re = part_sat;
      end else begin : g_im
        assign row_off[k].im = part_sat;
      end
    end
  end

  always_comb begin
    row_next = work_product;
    if (!work_product.used[J]) begin
      row_next.r_diag[J]     = R_ONE;
      row_next.r_inv[J].mant = FMANT_W'(1) << (FMANT_W - 1);
      row_next.r_inv[J].exp  = '0;
    end else begin
      row_next.r_diag[J] = (diag_round > DQ_W'({CHOL_W{1'b1}})) ? '1 : CHOL_W'(diag_round);
      if (inv_mant[FMANT_W]) begin
        row_next.r_inv[J].mant = FMANT_W'(1) << (FMANT_W - 1);
        row_next.r_inv[J].exp  = FEXP_W'(shift_product) - FEXP_W'(2);
      end else begin
        row_next.r_inv[J].mant = FMANT_W'(inv_mant);
        row_next.r_inv[J].exp  = FEXP_W'(shift_product) - FEXP_W'(3);
      end
    end
    for (int k = int'(J) + 1; k < int'(LAYERS); k++) begin
      row_next.r_off[pair_index(J, k)] = work_product.used[J] ? row_off[k] : '0;
    end
  end

  always_ff @(posedge clk) work_row <= row_next;

  // TRAILING UPDATE
  if (J == LAYERS - 1) begin : g_last
    assign out_work = work_row;
  end else begin : g_update
    chol_work_t                 work_update;
    chol_work_t                 update_next;
    acc_t       [   LAYERS-1:0] diag_sum;
    acc_cplx_t  [OFF_PAIRS-1:0] off_sum;

    gmd_ldl_delay #(
        .W    ($bits(chol_work_t)),
        .DEPTH(MUL_LATENCY + 1)
    ) u_update_wait (
        .clk     (clk),
        .in_data (work_row),
        .out_data(work_update)
    );

    for (genvar k = 0; k < LAYERS; k++) begin : g_k
      for (genvar l = k; l < LAYERS; l++) begin : g_l
        if (k > J) begin : g_live
          chol_cplx_t a;
          chol_cplx_t b;
          prod_t [3:0] part;  // re re, im im, re im, im re
          acc_t sum_re;
          acc_t sum_im;

          assign a = work_row.r_off[pair_index(J, k)];
          assign b = work_row.r_off[pair_index(J, l)];

          for (genvar m = 0; m < 4; m++) begin : g_mul
            if (k < l || m < 2) begin : g_used
              gmd_ldl_mul #(
                  .A_W(CHOL_W),
                  .B_W(CHOL_W)
              ) u_mul (
                  .clk    (clk),
                  .a      ((m == 0 || m == 2) ? a.re : a.im),
                  .b      ((m == 0 || m == 3) ? b.re : b.im),
                  .product(part[m])
              );
            end else begin : g_none
              assign part[m] = '0;
            end
          end

          // conj(r_Jk) r_Jl
          always_ff @(posedge clk) begin
            sum_re <= ACC_W'(part[0]) + ACC_W'(part[1]);
            sum_im <= ACC_W'(part[2]) - ACC_W'(part[3]);
          end

          if (k == l) begin : g_diag
            /* verilator lint_off UNUSEDSIGNAL */
            acc_t unused_im;
            /* verilator lint_on UNUSEDSIGNAL */
            assign unused_im   = sum_im;
            assign diag_sum[k] = sum_re;
          end else begin : g_off
            assign off_sum[pair_index(k, l)].re = sum_re;
            assign off_sum[pair_index(k, l)].im = sum_im;
          end
        end else if (k == l) begin : g_done_diag
          assign diag_sum[k] = '0;
        end else begin : g_done_off
          assign off_sum[pair_index(k, l)] = '0;
        end
      end
    end

    always_comb begin
      update_next = work_update;
      for (int k = 0; k < int'(LAYERS); k++) begin
        update_next.acc_diag[k] = work_update.acc_diag[k] - diag_sum[k];
        for (int l = k + 1; l < int'(LAYERS); l++) begin
          update_next.acc_off[pair_index(k, l)].re = work_update.acc_off[pair_index(k, l)].re -
              off_sum[pair_index(k, l)].re;
          update_next.acc_off[pair_index(k, l)].im = work_update.acc_off[pair_index(k, l)].im -
              off_sum[pair_index(k, l)].im;
        end
      end
    end

    always_ff @(posedge clk) out_work <= update_next;
  end

endmodule
