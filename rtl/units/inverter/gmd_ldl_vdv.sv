// V D^-1 and (V D^-1) V^H of the LDL^H core, one column per cycle.
module gmd_ldl_vdv
  import gmd_ldl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,       // first column, with v and delta
    // Only the strict upper triangle of V is read; its unit diagonal is implied.
    /* verilator lint_off UNUSEDSIGNAL */
    input  v_cplx_t     [    DIM-1:0][DIM-1:0] v,           // held for SPACING cycles
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    DIM-1:0][ DW-1:0] delta_mant,  // with v
    input  exp_t        [    DIM-1:0]          delta_exp,
    output z_cplx_t     [ENTRIES-1:0]          z,           // VDV_LATENCY cycles after start
    output logic signed [     EW-1:0]          zeta         // weight 2^zeta of z, with z
);

  // Slot s works on column DIM - 1 - s, so every column of V D^-1 that a column of z
  // needs is formed before it.
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned T_EXP = 2;  // shifts and zeta registered
  localparam int unsigned T_SHIFT = MUL_LATENCY;  // shift of the scaled products
  localparam int unsigned T_A = T_SHIFT + 1;  // V D^-1 column written
  localparam int unsigned T_Z = T_A;  // products of a column of z
  localparam int unsigned T_SUM = T_Z + MUL_LATENCY;  // rounded sums
  localparam int unsigned T_ZW = T_SUM + 1;  // z column written
  localparam int unsigned LAST = T_ZW + DIM - 1;
  localparam int unsigned PRODUCTS = 4;  // most products of one column of z, at column 1
  localparam int unsigned PROD_W = ZW + VW;
  localparam int unsigned SUM_W = PROD_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  localparam v_comp_t V_ONE = v_comp_t'(1) <<< VF;
  localparam sum_t OUT_MAX = (sum_t'(1) <<< (ZW - 1)) - sum_t'(1);
  localparam sum_t OUT_MIN = -(sum_t'(1) <<< (ZW - 1));
  localparam sum_t HALF = sum_t'(1) <<< (VF - 1);

  // Products a_jm conj(v_km) of column k, j <= k < m, numbered j-major
  function automatic int pair_count(input int k);
    return (k + 1) * (DIM - 1 - k);
  endfunction

  function automatic int pair_row(input int k, input int p);
    return (k + 1 < DIM) ? p / (DIM - 1 - k) : 0;
  endfunction

  function automatic int pair_col(input int k, input int p);
    return (k + 1 < DIM) ? k + 1 + p % (DIM - 1 - k) : 0;
  endfunction

  // SLOT TIMING
  logic [LAST:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) slot[LAST:1] <= '0;
    else slot[LAST:1] <= slot[LAST-1:0];
  end

  assign slot[0] = start;

  // BLOCK EXPONENT OF THE INVERSE
  exp_t        [DIM-1:0]              delta_exp_q;
  logic signed [ EW-1:0]              exp_max;
  logic        [DIM-1:0][SHIFT_W-1:0] shift;
  logic        [DIM-1:0][SHIFT_W-1:0] shift_late;
  logic signed [ EW-1:0]              zeta_a;

  always_ff @(posedge clk) begin
    logic signed [EW-1:0] largest;
    largest = delta_exp[0];
    for (int m = 1; m < DIM; m++) begin
      if (delta_exp[m] > largest) largest = delta_exp[m];
    end
    exp_max     <= largest;
    delta_exp_q <= delta_exp;
  end

  // The shift saturates at the largest code, which rounds every product to zero as well.
  always_ff @(posedge clk) begin
    for (int m = 0; m < DIM; m++) begin
      logic signed [EW:0] amount;
      amount = (EW + 1)'(exp_max) - (EW + 1)'(delta_exp_q[m]) + (EW + 1)'(VF + DW - ZT);
      shift[m] <= (amount > (EW + 1)'({SHIFT_W{1'b1}})) ? {SHIFT_W{1'b1}} : SHIFT_W'(amount);
    end
    zeta_a <= exp_max + EW'(DW) - EW'(ZT);
  end

  gmd_ldl_delay #(
      .W    (DIM * SHIFT_W),
      .DEPTH(T_SHIFT - T_EXP)
  ) u_shift_delay (
      .clk     (clk),
      .in_data (shift),
      .out_data(shift_late)
  );

  gmd_ldl_delay #(
      .W    (EW),
      .DEPTH(VDV_LATENCY - T_EXP)
  ) u_zeta_delay (
      .clk     (clk),
      .in_data (zeta_a),
      .out_data(zeta)
  );

  // V D^-1, ONE LANE PER ROW
  logic [     DW-1:0] mant;
  logic [SHIFT_W-1:0] shift_sel;

  always_comb begin
    mant      = delta_mant[DIM-1];
    shift_sel = shift_late[DIM-1];
    for (int s = 1; s < DIM; s++) begin
      if (slot[s]) mant = delta_mant[DIM-1-s];
      if (slot[T_SHIFT+s]) shift_sel = shift_late[DIM-1-s];
    end
  end

  z_cplx_t [DIM-1:0][DIM-1:0] a;

  for (genvar j = 0; j < DIM; j++) begin : g_a_row
    v_cplx_t operand;
    z_cplx_t scaled;

    always_comb begin
      operand = '0;
      for (int s = 0; s < DIM; s++) begin
        if (s == 0 || slot[s]) begin
          operand = '0;
          if (j < DIM - 1 - s) operand = v[j][DIM-1-s];
          else if (j == DIM - 1 - s) operand[0] = V_ONE;
        end
      end
    end

    gmd_ldl_scale #(
        .A_W  (VW),
        .M_W  (DW),
        .OUT_W(ZW)
    ) u_scale (
        .clk   (clk),
        .a     (operand),
        .mant  (mant),
        .shift (shift_sel),
        .result(scaled)
    );

    for (genvar m = 0; m < DIM; m++) begin : g_a_col
      if (m >= j) begin : g_upper
        always_ff @(posedge clk) begin
          if (slot[T_A+DIM-1-m]) a[j][m] <= scaled;
        end
      end else begin : g_lower
        assign a[j][m] = '0;
      end
    end
  end

  // V AT THE PRODUCTS
  v_cplx_t [DIM-1:0][DIM-1:0] v_late;

  for (genvar k = 0; k < DIM; k++) begin : g_v_row
    for (genvar m = 0; m < DIM; m++) begin : g_v_col
      if (m > k) begin : g_upper
        gmd_ldl_delay #(
            .W    (2 * VW),
            .DEPTH(T_Z)
        ) u_v_delay (
            .clk     (clk),
            .in_data (v[k][m]),
            .out_data(v_late[k][m])
        );
      end else begin : g_lower
        assign v_late[k][m] = '0;
      end
    end
  end

  // PRODUCTS OF ONE COLUMN OF Z
  // Column k reads the columns of V D^-1 right of k. The last of them is written at
  // T_A + s - 1, so the products of slot s can start at T_Z + s with T_Z = T_A.
  logic signed [PRODUCTS-1:0][3:0][PROD_W-1:0] part;  // rr, ri, ii, ir

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    z_cplx_t a_operand;
    v_cplx_t v_operand;

    always_comb begin
      a_operand = '0;
      v_operand = '0;
      for (int s = 1; s < DIM; s++) begin
        if (slot[T_Z+s] && p < pair_count(DIM - 1 - s)) begin
          a_operand = a[pair_row(DIM-1-s, p)][pair_col(DIM-1-s, p)];
          v_operand = v_late[DIM-1-s][pair_col(DIM-1-s, p)];
        end
      end
    end

    gmd_ldl_cmul #(
        .A_W(ZW),
        .B_W(VW)
    ) u_cmul (
        .clk (clk),
        .a   (a_operand),
        .b   (v_operand),
        .part(part[p])
    );
  end

  // ROUNDED SUMS, ONE LANE PER ROW
  // The products a conj(v) go straight into the row sums, which takes the place of a
  // separate complex add after the multipliers. The row sum is registered in two parts, which
  // are added in the cycle that writes z, because the whole tree behind the slot select missed
  // the clock. The head holds the diagonal term, the rounding constant and the row's first
  // product, and the tail the row's other products.
  sum_t [DIM-1:0][1:0] head;
  sum_t [DIM-1:0][1:0] tail;
  sum_t [DIM-1:0][1:0] total;

  for (genvar j = 0; j < DIM; j++) begin : g_sum
    always_ff @(posedge clk) begin
      sum_t [1:0] head_acc;
      sum_t [1:0] tail_acc;
      head_acc = {2{HALF}};
      tail_acc = '0;
      for (int s = 0; s < DIM; s++) begin
        if (slot[T_SUM+s] && s + j < int'(DIM)) begin
          for (int c = 0; c < 2; c++) begin
            head_acc[c] = (sum_t'($signed(a[j][DIM-1-s][c])) <<< VF) + HALF;
          end
          tail_acc = '0;
          for (int p = 0; p < pair_count(DIM - 1 - s); p++) begin
            if (pair_row(DIM - 1 - s, p) == j && p == j * s) begin
              head_acc[0] += sum_t'($signed(part[p][0])) + sum_t'($signed(part[p][2]));
              head_acc[1] += sum_t'($signed(part[p][3])) - sum_t'($signed(part[p][1]));
            end else if (pair_row(DIM - 1 - s, p) == j) begin
              tail_acc[0] += sum_t'($signed(part[p][0])) + sum_t'($signed(part[p][2]));
              tail_acc[1] += sum_t'($signed(part[p][3])) - sum_t'($signed(part[p][1]));
            end
          end
        end
      end
      head[j] <= head_acc;
      tail[j] <= tail_acc;
    end

    for (genvar c = 0; c < 2; c++) begin : g_total
      assign total[j][c] = head[j][c] + tail[j][c];
    end
  end

  // COLUMNS OF Z
  for (genvar j = 0; j < DIM; j++) begin : g_z_row
    for (genvar k = j; k < DIM; k++) begin : g_z_col
      for (genvar c = 0; c < 2; c++) begin : g_part
        sum_t shifted;

        assign shifted = total[j][c] >>> VF;

        always_ff @(posedge clk) begin
          if (slot[T_ZW+DIM-1-k]) begin
            if (j == k && c == 1) z[entry(j, k)][c] <= '0;
            else if (shifted > OUT_MAX) z[entry(j, k)][c] <= ZW'(OUT_MAX);
            else if (shifted < OUT_MIN) z[entry(j, k)][c] <= ZW'(OUT_MIN);
            else z[entry(j, k)][c] <= ZW'(shifted);
          end
        end
      end
    end
  end

endmodule
