// One layer step of the permuted Cholesky factorization, taking each rotation as two beats.
module gmd_perm_chol_layer
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_perm_chol_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  chol_beat_t in_beat,
    output chol_beat_t out_beat  // layer_latency(J) cycles after in_beat
);

  localparam logic [P_W-1:0] ONE = P_W'(1) << P_FRAC;
  localparam logic [CHOL_W-1:0] R_ONE = CHOL_W'(1) << CHOL_FRAC;
  localparam acc_t PIVOT_BIAS = acc_t'((1 << (ACC_FRAC - P_FRAC - 1)) - 1);
  localparam int unsigned CMP_W = PIVOT_RAW_W + 1;
  localparam int unsigned ROOT_EXP = 23;  // 1 / sqrt(d) = root x 2^(shift - 23)
  localparam int unsigned DIAG_SHIFT = P_FRAC + ROOT_EXP - CHOL_FRAC;
  localparam int unsigned OFF_SHIFT = ACC_FRAC + ROOT_EXP - CHOL_FRAC;
  localparam int unsigned DQ_W = P_W + ROOT_W + 2;
  localparam int unsigned NQ_W = ACC_W + ROOT_W + 1;
  localparam int unsigned PROD_W = 2 * CHOL_W;
  localparam int unsigned ROW_TAPS = UPDATE_LATENCY - 1;
  localparam logic PIVOT_SECOND = 1'(diag_beat(J));  // beat that carries d_J
  localparam int unsigned PIVOT_LANE = diag_lane(J);
  localparam chol_t R_MAX = {1'b0, {(CHOL_W - 1) {1'b1}}};
  localparam chol_t R_MIN = {1'b1, {(CHOL_W - 1) {1'b0}}};

  typedef logic signed [NQ_W-1:0] nq_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // PIVOT
  // P_jj - rnd(s_j, 18) is the rounding of P_jj x 2^18 - s_j with ties toward minus infinity.
  chol_beat_t                    work_pivot;
  logic signed [PIVOT_RAW_W-1:0] pivot_raw;

  always_ff @(posedge clk) begin
    work_pivot <= in_beat;
    pivot_raw  <= PIVOT_RAW_W'((in_beat.acc_diag[PIVOT_LANE] + PIVOT_BIAS) >>> (ACC_FRAC - P_FRAC));
  end

  // CLAMP AND FLAG
  chol_beat_t                   work_clamp;
  logic        [       P_W-1:0] pivot;
  logic        [RSQRT_IN_W-1:0] root_in;
  logic signed [     CMP_W-1:0] pivot_wide;
  logic        [       P_W-1:0] pivot_next;
  logic        [       P_W-5:0] quarter;
  logic                         on_pivot;
  logic                         flagged;

  assign on_pivot   = work_pivot.second == PIVOT_SECOND;
  assign pivot_wide = CMP_W'(pivot_raw);
  assign flagged    = work_pivot.used[J] && pivot_wide < $signed(CMP_W'(work_pivot.lambda_d));

  always_comb begin
    if (!work_pivot.used[J]) pivot_next = ONE;
    else if (flagged) pivot_next = work_pivot.lambda_d;
    else pivot_next = P_W'(pivot_raw);
  end

  // The root takes d / 64 as U0.32, which saturates for a pivot of 64 or more.
  assign quarter = pivot_next[P_W-1:4];

  always_ff @(posedge clk) begin
    work_clamp     <= work_pivot;
    work_clamp.ill <= work_pivot.ill || (on_pivot && flagged);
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

  // An odd layer waits one more cycle, so that its first beat meets the root.
  chol_beat_t           work_root;
  logic       [P_W-1:0] pivot_root;

  gmd_ldl_delay #(
      .W    ($bits(chol_beat_t) + P_W),
      .DEPTH(RSQRT_LATENCY + diag_beat(J))
  ) u_root_wait (
      .clk     (clk),
      .in_data ({work_clamp, pivot}),
      .out_data({work_root, pivot_root})
  );

  // The root is live for the first beat and held for the second.
  logic [      ROOT_W-1:0] root_held;
  logic [ROOT_SHIFT_W-1:0] shift_held;
  logic [      ROOT_W-1:0] root_beat;
  logic [ROOT_SHIFT_W-1:0] shift_beat;

  always_ff @(posedge clk) begin
    root_held  <= root;
    shift_held <= root_shift;
  end

  assign root_beat  = work_root.second ? root_held : root;
  assign shift_beat = work_root.second ? shift_held : root_shift;

  // ROW PRODUCTS
  // One multiplier per entry of the row takes the real part, then the imaginary part.
  logic signed [DQ_W-1:0] diag_product;
  nq_t [LAYERS-1:0] off_product;

  gmd_ldl_mul #(
      .A_W(P_W + 1),
      .B_W(ROOT_W + 1)
  ) u_mul_diag (
      .clk    (clk),
      .a      ($signed({1'b0, pivot_root})),
      .b      ($signed({1'b0, root_beat})),
      .product(diag_product)
  );

  for (genvar k = 0; k < LAYERS; k++) begin : g_row_mul
    if (k > J) begin : g_off
      gmd_ldl_mul #(
          .A_W(ACC_W),
          .B_W(ROOT_W + 1)
      ) u_mul_off (
          .clk    (clk),
          .a      (work_root.acc_off[pair_index(J, k)]),
          .b      ($signed({1'b0, root_beat})),
          .product(off_product[k])
      );
    end else begin : g_none
      assign off_product[k] = '0;
    end
  end

  chol_beat_t                    work_product;
  logic       [ROOT_SHIFT_W-1:0] shift_product;

  gmd_ldl_delay #(
      .W    ($bits(chol_beat_t) + ROOT_SHIFT_W),
      .DEPTH(MUL_LATENCY)
  ) u_product_wait (
      .clk     (clk),
      .in_data ({work_root, shift_beat}),
      .out_data({work_product, shift_product})
  );

  // ROW ROUNDING
  // Each rounding shifts one bit short, adds one and drops the last bit.
  logic       [  DQ_W-1:0] diag_floor;
  logic       [  DQ_W-1:0] diag_round;
  chol_t      [LAYERS-1:0] row_off;
  chol_beat_t              row_next;
  chol_beat_t              work_row;

  assign diag_floor = DQ_W'(diag_product) >> (DIAG_SHIFT - 1 - 32'(shift_product));
  assign diag_round = (diag_floor + 1'b1) >> 1;

  for (genvar k = 0; k < LAYERS; k++) begin : g_row_round
    nq_t part_floor;
    nq_t part_round;

    assign part_floor = off_product[k] >>> (OFF_SHIFT - 1 - 32'(shift_product));
    assign part_round = (part_floor + nq_t'(1)) >>> 1;

    always_comb begin
      if (part_round > nq_t'(R_MAX)) row_off[k] = R_MAX;
      else if (part_round < nq_t'(R_MIN)) row_off[k] = R_MIN;
      else row_off[k] = chol_t'(part_round);
    end
  end

  always_comb begin
    row_next = work_product;
    if (work_product.second == PIVOT_SECOND) begin
      if (!work_product.used[J]) row_next.r_diag[PIVOT_LANE] = R_ONE;
      else if (diag_round > DQ_W'({CHOL_W{1'b1}})) row_next.r_diag[PIVOT_LANE] = '1;
      else row_next.r_diag[PIVOT_LANE] = CHOL_W'(diag_round);
    end else if (!PIVOT_SECOND) begin
      // The second beat's entry of this lane is written by the next layer. Zeroing it here
      // leaves the lane unread before this stage, so synthesis keeps no registers for it.
      row_next.r_diag[PIVOT_LANE] = '0;
    end
    for (int k = int'(J) + 1; k < int'(LAYERS); k++) begin
      row_next.r_off[pair_index(J, k)] = work_product.used[J] ? row_off[k] : '0;
    end
  end

  always_ff @(posedge clk) work_row <= row_next;

  // TRAILING UPDATE
  if (J == LAYERS - 1) begin : g_last
    assign out_beat = work_row;
  end else begin : g_update
    chol_beat_t [   ROW_TAPS:1] row_tap;  // work_row one to four cycles later
    chol_beat_t                 update_next;
    acc_t       [   LAYERS-1:0] diag_sum;
    acc_t       [OFF_PAIRS-1:0] off_sum;

    always_ff @(posedge clk) begin
      row_tap[1] <= work_row;
      for (int t = 2; t <= int'(ROW_TAPS); t++) row_tap[t] <= row_tap[t-1];
    end

    for (genvar k = 0; k < LAYERS; k++) begin : g_k
      for (genvar l = k; l < LAYERS; l++) begin : g_l
        if (k > J && k == l) begin : g_square
          // |r_Jk|^2 squares the real part, then the imaginary part, of the beat that
          // meets its own diagonal lane at the accumulate.
          chol_t operand;
          prod_t square;
          prod_t square_held;
          acc_t  sum;

          if (diag_beat(k) == 0) begin : g_first
            assign operand = work_row.r_off[pair_index(J, k)];
          end else begin : g_second
            assign operand = row_tap[1].r_off[pair_index(J, k)];
          end

          gmd_ldl_mul #(
              .A_W(CHOL_W),
              .B_W(CHOL_W)
          ) u_mul (
              .clk    (clk),
              .a      (operand),
              .b      (operand),
              .product(square)
          );

          always_ff @(posedge clk) begin
            square_held <= square;
            sum         <= ACC_W'(square_held) + ACC_W'(square);
          end

          assign diag_sum[k] = sum;
        end else if (k > J) begin : g_pair
          // conj(r_Jk) r_Jl: re re + im im on the first cycle, re im - im re on the second.
          // Both beats of the row are present from the cycle after the first one is rounded.
          localparam int unsigned A_LANE = pair_index(J, k);
          localparam int unsigned B_LANE = pair_index(J, l);

          logic  second_cycle;
          chol_t a_re;
          chol_t a_im;
          chol_t b_other;
          prod_t by_re;
          prod_t by_im;
          acc_t  sum;

          assign second_cycle = row_tap[1].second;

          assign a_re    = second_cycle ? row_tap[2].r_off[A_LANE] : row_tap[1].r_off[A_LANE];
          assign a_im    = second_cycle ? row_tap[1].r_off[A_LANE] : work_row.r_off[A_LANE];
          assign b_other = second_cycle ? row_tap[2].r_off[B_LANE] : work_row.r_off[B_LANE];

          gmd_ldl_mul #(
              .A_W(CHOL_W),
              .B_W(CHOL_W)
          ) u_mul_re (
              .clk    (clk),
              .a      (a_re),
              .b      (row_tap[1].r_off[B_LANE]),
              .product(by_re)
          );

          gmd_ldl_mul #(
              .A_W(CHOL_W),
              .B_W(CHOL_W)
          ) u_mul_im (
              .clk    (clk),
              .a      (a_im),
              .b      (b_other),
              .product(by_im)
          );

          always_ff @(posedge clk) begin
            if (row_tap[3].second) sum <= ACC_W'(by_re) - ACC_W'(by_im);
            else sum <= ACC_W'(by_re) + ACC_W'(by_im);
          end

          assign off_sum[pair_index(k, l)] = sum;
        end else if (k == l) begin : g_done_diag
          assign diag_sum[k] = '0;
        end else begin : g_done_pair
          assign off_sum[pair_index(k, l)] = '0;
        end
      end
    end

    // The real sums meet the first beat and the imaginary sums the second.
    always_comb begin
      update_next = row_tap[ROW_TAPS];
      for (int i = 0; i < int'(DIAG_LANES); i++) begin
        update_next.acc_diag[i] = row_tap[ROW_TAPS].acc_diag[i] -
            (row_tap[ROW_TAPS].second ? diag_sum[BEATS*i+1] : diag_sum[BEATS*i]);
      end
      for (int m = 0; m < int'(OFF_PAIRS); m++) begin
        update_next.acc_off[m] = row_tap[ROW_TAPS].acc_off[m] - off_sum[m];
      end
    end

    always_ff @(posedge clk) out_beat <= update_next;
  end

endmodule
