// Pivot reciprocal, its scaled inverse pivot and one row of U.
module gmd_ldl_row
  import gmd_ldl_pkg::*;
#(
    parameter int unsigned J = 0
) (
    input  logic                  clk,
    input  logic        [P_W-1:0] pivot,       // at cycle c + 1
    input  logic        [ GW-1:0] gamma_mant,  // at cycle c, with w
    input  logic signed [ EW-1:0] gamma_exp,
    // Entries at and left of the diagonal are not part of U.
    /* verilator lint_off UNUSEDSIGNAL */
    input  s_cplx_t     [DIM-1:0] w,           // row J of S^(J), entries k > J used
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ DW-1:0] delta_mant,  // at cycle c + 18
    output logic signed [ EW-1:0] delta_exp,
    output v_cplx_t     [DIM-1:0] u            // at cycle c + 19, entries k > J valid
);

  localparam int unsigned X_W = P_W;
  localparam int unsigned WY_W = S_W + RW + 1;
  localparam int unsigned GY_W = GW + RW + 2;
  localparam int unsigned W_DELAY = RECIP_LATENCY + 2;

  typedef logic signed [WY_W-1:0] wy_comp_t;

  localparam wy_comp_t WY_ONE = 1;
  localparam wy_comp_t V_MAX = (wy_comp_t'(1) <<< (VW - 1)) - WY_ONE;
  localparam wy_comp_t V_MIN = -(wy_comp_t'(1) <<< (VW - 1));

  // NORMALIZE THE PIVOT
  logic [    X_W-1:0] x;
  logic [SHIFT_W-1:0] pivot_len;

  always_ff @(posedge clk) begin
    pivot_len <= bitlen(128'(pivot));
    x         <= X_W'(pivot << (SHIFT_W'(X_W) - bitlen(128'(pivot))));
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

  // OPERANDS AT THE RECIPROCAL
  logic        [     GW-1:0] gamma_mant_d;
  logic signed [     EW-1:0] gamma_exp_d;
  logic        [SHIFT_W-1:0] pivot_len_d;

  gmd_ldl_delay #(
      .W    (GW + EW),
      .DEPTH(W_DELAY)
  ) u_gamma_delay (
      .clk     (clk),
      .in_data ({gamma_mant, gamma_exp}),
      .out_data({gamma_mant_d, gamma_exp_d})
  );

  gmd_ldl_delay #(
      .W    (SHIFT_W),
      .DEPTH(RECIP_LATENCY)
  ) u_len_delay (
      .clk     (clk),
      .in_data (pivot_len),
      .out_data(pivot_len_d)
  );

  // DELTA = GAMMA / PIVOT
  logic signed [GY_W-1:0] gamma_y;
  logic signed [  EW-1:0] gamma_exp_m;

  gmd_ldl_mul #(
      .A_W(GW + 1),
      .B_W(RW + 1)
  ) u_mul_delta (
      .clk    (clk),
      .a      ($signed({1'b0, gamma_mant_d})),
      .b      ($signed({1'b0, y})),
      .product(gamma_y)
  );

  // The product lies in [2^(GW+RW-2), 2^(GW+RW)), so its length is one of two values.
  logic top_bit;
  logic [SHIFT_W-1:0] pivot_len_m;

  gmd_ldl_delay #(
      .W    (EW + SHIFT_W),
      .DEPTH(2)
  ) u_exp_delay (
      .clk     (clk),
      .in_data ({gamma_exp_d, pivot_len_d}),
      .out_data({gamma_exp_m, pivot_len_m})
  );

  assign top_bit = gamma_y[GW+RW-1];

  always_ff @(posedge clk) begin
    delta_mant <= top_bit ? gamma_y[GW+RW-1-:DW] : gamma_y[GW+RW-2-:DW];
    delta_exp  <= gamma_exp_m - EW'(pivot_len_m) - EW'(RW - 1) + EW'(top_bit ? GW + RW : GW + RW - 1)
        - EW'(DW);
  end

  // ROW OF U
  for (genvar k = 0; k < DIM; k++) begin : g_col
    if (k > int'(J)) begin : g_used
      for (genvar c = 0; c < 2; c++) begin : g_part
        wy_comp_t              w_y;
        wy_comp_t              w_y_shifted;
        wy_comp_t              w_y_rounded;
        logic signed [S_W-1:0] w_comp;

        gmd_ldl_delay #(
            .W    (S_W),
            .DEPTH(W_DELAY)
        ) u_w_delay (
            .clk     (clk),
            .in_data (w[k][c]),
            .out_data(w_comp)
        );

        gmd_ldl_mul #(
            .A_W(S_W),
            .B_W(RW + 1)
        ) u_mul_u (
            .clk    (clk),
            .a      (w_comp),
            .b      ($signed({1'b0, y})),
            .product(w_y)
        );

        // rnd(w y, len + RW - 1 - VF) as a shift by one less, then a half-step
        always_ff @(posedge clk) begin
          w_y_shifted <= w_y >>> (pivot_len_m + SHIFT_W'(RW - 2 - VF));
        end

        assign w_y_rounded = (w_y_shifted + WY_ONE) >>> 1;

        always_ff @(posedge clk) begin
          if (w_y_rounded > V_MAX) u[k][c] <= VW'(V_MAX);
          else if (w_y_rounded < V_MIN) u[k][c] <= VW'(V_MIN);
          else u[k][c] <= VW'(w_y_rounded);
        end
      end
    end else begin : g_unused
      assign u[k] = '0;
    end
  end

endmodule
