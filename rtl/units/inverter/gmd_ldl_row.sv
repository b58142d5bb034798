// Pivot reciprocal, its scaled inverse pivot and one row of U on one shared product lane.
module gmd_ldl_row
  import gmd_ldl_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,       // with w
    input  logic        [P_W-1:0] pivot,       // one cycle after start, held
    input  logic        [ GW-1:0] gamma_mant,  // with w
    input  logic signed [ EW-1:0] gamma_exp,
    // Entries at and left of the diagonal are not part of U.
    /* verilator lint_off UNUSEDSIGNAL */
    input  s_cplx_t     [DIM-1:0] w,           // row J of S^(J), held for SPACING cycles
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ DW-1:0] delta_mant,  // at delta_at(J)
    output logic signed [ EW-1:0] delta_exp,
    output v_cplx_t     [DIM-1:0] u            // entry k > J at u_at(J, k)
);

  localparam int unsigned X_W = P_W;
  localparam int unsigned WY_W = S_W + RW + 1;
  localparam int unsigned U_COUNT = DIM - 1 - J;
  localparam int unsigned Y_AT = RECIP_LATENCY + 1;  // reciprocal, from start
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned PRODUCT_AT = Y_AT + MUL_LATENCY;  // first product, ROW_Y + 2
  localparam int unsigned LAST = PRODUCT_AT + U_COUNT;

  typedef logic signed [WY_W-1:0] wy_comp_t;

  localparam wy_comp_t WY_ONE = 1;
  localparam wy_comp_t V_MAX = (wy_comp_t'(1) <<< (VW - 1)) - WY_ONE;
  localparam wy_comp_t V_MIN = -(wy_comp_t'(1) <<< (VW - 1));

  // SLOT TIMING
  logic [LAST:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) slot[LAST:1] <= '0;
    else slot[LAST:1] <= slot[LAST-1:0];
  end

  assign slot[0] = start;

  // NORMALIZE THE PIVOT
  // x goes to the reciprocal without a register, because the reciprocal registers its input
  // and the row multipliers need the cycle for their operand registers.
  logic [    X_W-1:0] x;
  logic [SHIFT_W-1:0] pivot_len;

  assign x = X_W'(pivot << (SHIFT_W'(X_W) - bitlen(128'(pivot))));

  always_ff @(posedge clk) begin
    pivot_len <= bitlen(128'(pivot));
  end

  // RECIPROCAL
  logic [RW-1:0] y;

  gmd_recip #(
      .IN_W (X_W),
      .OUT_W(RW)
  ) u_recip (
      .clk  (clk),
      .in_x (x),
      .out_y(y)
  );

  // LANE OPERANDS
  // Slot s < U_COUNT multiplies w_(J+1+s) by the reciprocal, and the last slot multiplies Gamma.
  s_cplx_t lane_in;
  // Row 3 has no entries of U, so it reads only the real lane and the delta bits of its product.
  /* verilator lint_off UNUSEDSIGNAL */
  s_cplx_t lane;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lane_in = '0;
    lane_in[0] = S_W'(gamma_mant);
    for (int s = 0; s < int'(U_COUNT); s++) begin
      if (slot[s]) lane_in = w[int'(J)+1+s];
    end
  end

  gmd_ldl_delay #(
      .W    (2 * S_W),
      .DEPTH(Y_AT)
  ) u_lane_delay (
      .clk     (clk),
      .in_data (lane_in),
      .out_data(lane)
  );

  logic        [SHIFT_W-1:0] pivot_len_m;
  logic signed [     EW-1:0] gamma_exp_m;

  gmd_ldl_delay #(
      .W    (SHIFT_W),
      .DEPTH(PRODUCT_AT - 2)
  ) u_len_delay (
      .clk     (clk),
      .in_data (pivot_len),
      .out_data(pivot_len_m)
  );

  gmd_ldl_delay #(
      .W    (EW),
      .DEPTH(PRODUCT_AT)
  ) u_exp_delay (
      .clk     (clk),
      .in_data (gamma_exp),
      .out_data(gamma_exp_m)
  );

  // PRODUCTS
  /* verilator lint_off UNUSEDSIGNAL */
  wy_comp_t [1:0] w_y;
  /* verilator lint_on UNUSEDSIGNAL */

  gmd_ldl_mul #(
      .A_W    (S_W),
      .B_W    (RW + 1),
      .IN_REG (1'b1),
      .SPLIT_A(1'b1)
  ) u_mul_re (
      .clk    (clk),
      .a      (lane[0]),
      .b      ($signed({1'b0, y})),
      .product(w_y[0])
  );

  if (U_COUNT > 0) begin : g_imag
    gmd_ldl_mul #(
        .A_W    (S_W),
        .B_W    (RW + 1),
        .IN_REG (1'b1),
        .SPLIT_A(1'b1)
    ) u_mul_im (
        .clk    (clk),
        .a      (lane[1]),
        .b      ($signed({1'b0, y})),
        .product(w_y[1])
    );
  end else begin : g_real
    assign w_y[1] = '0;
  end

  // DELTA = GAMMA / PIVOT
  // The product lies in [2^(GW+RW-2), 2^(GW+RW)), so its length is one of two values.
  logic top_bit;

  assign top_bit = w_y[0][GW+RW-1];

  always_ff @(posedge clk) begin
    if (slot[LAST]) begin
      delta_mant <= top_bit ? w_y[0][GW+RW-1-:DW] : w_y[0][GW+RW-2-:DW];
      delta_exp  <= gamma_exp_m - EW'(pivot_len_m) - EW'(RW - 1)
          + EW'(top_bit ? GW + RW : GW + RW - 1) - EW'(DW);
    end
  end

  // ROW OF U
  // rnd(w y, len + RW - 1 - VF) as a shift by one less, then a half-step
  if (U_COUNT > 0) begin : g_u
    wy_comp_t [1:0] w_y_shifted;
    wy_comp_t [1:0] w_y_rounded;

    always_ff @(posedge clk) begin
      for (int c = 0; c < 2; c++) begin
        w_y_shifted[c] <= w_y[c] >>> (pivot_len_m + SHIFT_W'(RW - 2 - VF));
      end
    end

    for (genvar c = 0; c < 2; c++) begin : g_round
      assign w_y_rounded[c] = (w_y_shifted[c] + WY_ONE) >>> 1;
    end

    for (genvar k = 0; k < DIM; k++) begin : g_col
      if (k > int'(J)) begin : g_used
        for (genvar c = 0; c < 2; c++) begin : g_part
          always_ff @(posedge clk) begin
            if (slot[PRODUCT_AT+k-int'(J)]) begin
              if (w_y_rounded[c] > V_MAX) u[k][c] <= VW'(V_MAX);
              else if (w_y_rounded[c] < V_MIN) u[k][c] <= VW'(V_MIN);
              else u[k][c] <= VW'(w_y_rounded[c]);
            end
          end
        end
      end else begin : g_unused
        assign u[k] = '0;
      end
    end
  end else begin : g_no_u
    assign u = '0;
  end

endmodule
