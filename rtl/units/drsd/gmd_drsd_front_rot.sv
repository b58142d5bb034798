// Forward substitution and coefficients of one DRSD rotation per cycle.
module gmd_drsd_front_rot
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
(
    input  logic                                       clk,
    input  sub_cplx_t  [   LAYERS-1:0]                 in_b,          // layer order
    input  coef_t      [   LAYERS-1:0]                 in_r_diag,
    input  coef_cplx_t [OFF_PAIRS-1:0]                 in_r_off,
    input  sub_r_cplx_t [OFF_PAIRS-1:0]                in_r_sub,
    input  rinv_t      [   LAYERS-1:0]                 in_r_inv,
    input  logic       [      P_W-1:0]                 in_lambda,
    input  logic       [   LAYERS-1:0][     QAM_W-1:0] in_layer_qam,
    output z_cplx_t    [   LAYERS-1:0]                 out_z,         // LATENCY cycles later
    output coef_t      [   LAYERS-1:0]                 out_g,
    output coef_t      [   LAYERS-1:0]                 out_s,
    output coef_cplx_t [OFF_PAIRS-1:0]                 out_rho,
    output logic       [   LAYERS-1:0][      MU_W-1:0] out_mu
);

  // Layer i has n_i at stage 5i, its product with 1 / r_ii at 5i + 1 and z_i at 5i + 3.
  // The substitution runs SUB_GUARD fraction bits finer than z leaves it.
  localparam int unsigned LAYER_STAGES = 5;
  localparam int unsigned LATENCY = LAYER_STAGES * (LAYERS - 1) + 3;
  localparam int unsigned S_START = LATENCY - 6;  // slicing scale takes six stages
  localparam int unsigned K_START = LATENCY - 2;  // g, rho and mu take two

  localparam int unsigned N_W = 61;  // n_i, 44 fraction bits
  localparam int unsigned PROD_W = SUB_R_W + SUB_W;
  localparam int unsigned NM_W = N_W + RINV_W + 1;
  localparam int unsigned SHIFT_W = 8;
  localparam int signed Z_HAT_SHIFT_OFFSET = -(2 * SUB_FRAC + RINV_W - 1 - SUB_FRAC);
  localparam int signed Z_SHIFT_OFFSET = Z_HAT_SHIFT_OFFSET - SUB_GUARD;
  localparam int signed V_SHIFT_OFFSET = -(P_FRAC + RINV_W - 1 - DET_FRAC);
  localparam int unsigned V_W = 25;  // lambda_D / r_ii, clamped above every r_ii
  localparam int unsigned W_W = P_W + RINV_W + 1;
  localparam int unsigned KP_W = COEF_W + K_FRAC + 1;
  localparam int unsigned MU_PROD_W = P_W + Q_FRAC;
  localparam int unsigned MU_SHIFT = 42;

  typedef struct packed {
    sub_cplx_t [LAYERS-1:0]              b;
    coef_t [LAYERS-1:0]                  r_diag;
    coef_cplx_t [OFF_PAIRS-1:0]          r_off;
    sub_r_cplx_t [OFF_PAIRS-1:0]         r_sub;
    rinv_t [LAYERS-1:0]                  r_inv;
    logic [P_W-1:0]                      lambda;
    logic [LAYERS-1:0][QAM_W-1:0]        layer_qam;
  } carry_t;

  typedef struct packed {
    logic signed [N_W-1:0] im;
    logic signed [N_W-1:0] re;
  } n_cplx_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] rr;  // Re r Re z_hat
    logic signed [PROD_W-1:0] ii;  // Im r Im z
    logic signed [PROD_W-1:0] ri;  // Re r Im z
    logic signed [PROD_W-1:0] ir;  // Im r Re z
  } prod_t;

  function automatic logic [K_FRAC-1:0] k_of(input logic [QAM_W-1:0] code);
    case (code)
      3'd1: return K_MOD[1];
      3'd2: return K_MOD[2];
      3'd3: return K_MOD[3];
      default: return '0;
    endcase
  endfunction

  function automatic coef_t round_k(input logic signed [KP_W-1:0] value);
    return COEF_W'((value + KP_W'(1 << (K_FRAC - 1))) >>> K_FRAC);
  endfunction

  function automatic logic signed [KP_W-1:0] times_k(input coef_t value, input logic [QAM_W-1:0] code);
    return KP_W'(value) * $signed({1'b0, k_of(code)});
  endfunction

  // Some carried fields end before the last stage, and synthesis drops their flops.
  // verilator lint_off UNUSEDSIGNAL
  carry_t                                      carry_q   [0:LATENCY];
  // verilator lint_on UNUSEDSIGNAL

  prod_t                                       prod_q    [OFF_PAIRS];
  logic signed   [ NM_W-1:0]                   nm_re_q   [LAYERS];
  logic signed   [ NM_W-1:0]                   nm_im_q   [LAYERS];
  logic signed   [SHIFT_W-1:0]                 z_shift   [LAYERS];

  logic          [  W_W-1:0]                   w_q       [LAYERS];
  logic signed   [SHIFT_W-1:0]                 v_shift   [LAYERS];
  logic signed   [  V_W-1:0]                   v         [LAYERS];
  coef_t                                       u_q       [LAYERS];
  logic signed   [ KP_W-1:0]                   su_q      [LAYERS];
  logic signed   [ KP_W-1:0]                   gp_q      [LAYERS];
  logic signed   [ KP_W-1:0]                   rho_re_q  [OFF_PAIRS];
  logic signed   [ KP_W-1:0]                   rho_im_q  [OFF_PAIRS];
  logic          [MU_PROD_W-1:0]               mu16_q;
  logic          [MU_PROD_W-1:0]               mu64_q;

  coef_t         [   LAYERS-1:0]               g_q;
  coef_t         [   LAYERS-1:0]               s_q;
  coef_cplx_t    [OFF_PAIRS-1:0]               rho_q;
  logic          [   LAYERS-1:0][   MU_W-1:0]  mu_q;

  // CARRY
  assign carry_q[0].b         = in_b;
  assign carry_q[0].r_diag    = in_r_diag;
  assign carry_q[0].r_off     = in_r_off;
  assign carry_q[0].r_sub     = in_r_sub;
  assign carry_q[0].r_inv     = in_r_inv;
  assign carry_q[0].lambda    = in_lambda;
  assign carry_q[0].layer_qam = in_layer_qam;

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_carry
    always_ff @(posedge clk) carry_q[stage] <= carry_q[stage-1];
  end

  // FORWARD SUBSTITUTION
  for (genvar i = 0; i < LAYERS; i++) begin : g_layer
    localparam int unsigned N_STAGE = LAYER_STAGES * i;
    localparam int unsigned Z_STAGE = N_STAGE + 3;

    n_cplx_t n_q[0:N_STAGE];
    z_cplx_t z_q[Z_STAGE:LATENCY];

    // Running numerator, b_i at 44 fraction bits less one product per earlier layer
    assign n_q[0].re = N_W'(carry_q[0].b[i].re) <<< SUB_FRAC;
    assign n_q[0].im = N_W'(carry_q[0].b[i].im) <<< SUB_FRAC;

    for (genvar stage = 1; stage <= N_STAGE; stage++) begin : g_numerator
      localparam int unsigned PAIR = pair_index(stage / LAYER_STAGES - 1, i);
      if (stage % LAYER_STAGES == 0) begin : g_subtract
        always_ff @(posedge clk) begin
          n_q[stage].re <= n_q[stage-1].re
                            - (N_W'(prod_q[PAIR].rr) + N_W'(prod_q[PAIR].ii));
          n_q[stage].im <= n_q[stage-1].im
                            - (N_W'(prod_q[PAIR].ri) - N_W'(prod_q[PAIR].ir));
        end
      end else begin : g_hold
        always_ff @(posedge clk) n_q[stage] <= n_q[stage-1];
      end
    end

    // Product with 1 / r_ii
    always_ff @(posedge clk) begin
      nm_re_q[i] <= NM_W'(n_q[N_STAGE].re) * $signed({1'b0, carry_q[N_STAGE].r_inv[i].mant});
      nm_im_q[i] <= NM_W'(n_q[N_STAGE].im) * $signed({1'b0, carry_q[N_STAGE].r_inv[i].mant});
    end

    assign z_shift[i] = SHIFT_W'($signed(carry_q[N_STAGE+1].r_inv[i].exp)) + SHIFT_W'(Z_SHIFT_OFFSET);
    // z_i on the substitution's grid and conj(r_ik) z_i for the later layers k
    if (i < LAYERS - 1) begin : g_z_hat
      sub_cplx_t                z_hat;
      logic signed [SHIFT_W-1:0] z_hat_shift;

      assign z_hat_shift = z_shift[i] + SHIFT_W'(SUB_GUARD);

      gmd_lindet_round #(
          .IN_W   (NM_W),
          .OUT_W  (SUB_W),
          .SHIFT_W(SHIFT_W)
      ) u_z_hat_re (
          .clk      (clk),
          .in_value (nm_re_q[i]),
          .in_shift (z_hat_shift),
          .out_value(z_hat.re)
      );

      gmd_lindet_round #(
          .IN_W   (NM_W),
          .OUT_W  (SUB_W),
          .SHIFT_W(SHIFT_W)
      ) u_z_hat_im (
          .clk      (clk),
          .in_value (nm_im_q[i]),
          .in_shift (z_hat_shift),
          .out_value(z_hat.im)
      );

      for (genvar k = i + 1; k < LAYERS; k++) begin : g_product
        localparam int unsigned PAIR = pair_index(i, k);
        always_ff @(posedge clk) begin
          prod_q[PAIR].rr <= carry_q[Z_STAGE].r_sub[PAIR].re * z_hat.re;
          prod_q[PAIR].ii <= carry_q[Z_STAGE].r_sub[PAIR].im * z_hat.im;
          prod_q[PAIR].ri <= carry_q[Z_STAGE].r_sub[PAIR].re * z_hat.im;
          prod_q[PAIR].ir <= carry_q[Z_STAGE].r_sub[PAIR].im * z_hat.re;
        end
      end
    end

    gmd_lindet_round #(
        .IN_W   (NM_W),
        .OUT_W  (Z_W),
        .SHIFT_W(SHIFT_W)
    ) u_z_re (
        .clk      (clk),
        .in_value (nm_re_q[i]),
        .in_shift (z_shift[i]),
        .out_value(z_q[Z_STAGE].re)
    );

    gmd_lindet_round #(
        .IN_W   (NM_W),
        .OUT_W  (Z_W),
        .SHIFT_W(SHIFT_W)
    ) u_z_im (
        .clk      (clk),
        .in_value (nm_im_q[i]),
        .in_shift (z_shift[i]),
        .out_value(z_q[Z_STAGE].im)
    );

    for (genvar stage = Z_STAGE + 1; stage <= LATENCY; stage++) begin : g_z_delay
      always_ff @(posedge clk) z_q[stage] <= z_q[stage-1];
    end

    assign out_z[i] = z_q[LATENCY];

  end

  // SLICING SCALE
  // u_i = max(r_ii - lambda_D / r_ii, 0), then s_i = u_i K_ci.
  for (genvar i = 0; i < LAYERS; i++) begin : g_scale
    always_ff @(posedge clk) begin
      w_q[i] <= W_W'(carry_q[S_START].lambda) * W_W'(carry_q[S_START].r_inv[i].mant);
    end

    assign v_shift[i] = SHIFT_W'($signed(carry_q[S_START+1].r_inv[i].exp)) + SHIFT_W'(V_SHIFT_OFFSET);

    gmd_lindet_round #(
        .IN_W   (W_W + 1),
        .OUT_W  (V_W),
        .SHIFT_W(SHIFT_W)
    ) u_v (
        .clk      (clk),
        .in_value ($signed({1'b0, w_q[i]})),
        .in_shift (v_shift[i]),
        .out_value(v[i])
    );

    always_ff @(posedge clk) begin
      if (V_W'(carry_q[S_START+3].r_diag[i]) > v[i]) begin
        u_q[i] <= COEF_W'(V_W'(carry_q[S_START+3].r_diag[i]) - v[i]);
      end else begin
        u_q[i] <= '0;
      end
      su_q[i] <= times_k(u_q[i], carry_q[S_START+4].layer_qam[i]);
      s_q[i]  <= round_k(su_q[i]);
    end
  end

  // GAINS
  for (genvar i = 0; i < LAYERS; i++) begin : g_gain
    always_ff @(posedge clk) begin
      gp_q[i] <= times_k(carry_q[K_START].r_diag[i], carry_q[K_START].layer_qam[i]);
      g_q[i]  <= round_k(gp_q[i]);
    end
  end

  for (genvar i = 0; i < LAYERS; i++) begin : g_rho_row
    for (genvar k = i + 1; k < LAYERS; k++) begin : g_rho
      localparam int unsigned PAIR = pair_index(i, k);
      always_ff @(posedge clk) begin
        rho_re_q[PAIR] <= times_k(carry_q[K_START].r_off[PAIR].re, carry_q[K_START].layer_qam[k]);
        rho_im_q[PAIR] <= times_k(carry_q[K_START].r_off[PAIR].im, carry_q[K_START].layer_qam[k]);
        rho_q[PAIR].re <= round_k(rho_re_q[PAIR]);
        rho_q[PAIR].im <= round_k(rho_im_q[PAIR]);
      end
    end
  end

  // LAMBDA TERMS
  // Q_c for QPSK is 2^35, so that case is a shift of lambda_D.
  always_ff @(posedge clk) begin
    mu16_q <= MU_PROD_W'(carry_q[K_START].lambda) * MU_PROD_W'(Q_MOD[2]);
    mu64_q <= MU_PROD_W'(carry_q[K_START].lambda) * MU_PROD_W'(Q_MOD[3]);
    for (int i = 0; i < LAYERS; i++) begin
      case (carry_q[K_START+1].layer_qam[i])
        3'd1: mu_q[i] <= MU_W'((MU_PROD_W'(carry_q[K_START+1].lambda) + MU_PROD_W'(1 << 6)) >> 7);
        3'd2: mu_q[i] <= MU_W'((mu16_q + (MU_PROD_W'(1) << (MU_SHIFT - 1))) >> MU_SHIFT);
        3'd3: mu_q[i] <= MU_W'((mu64_q + (MU_PROD_W'(1) << (MU_SHIFT - 1))) >> MU_SHIFT);
        default: mu_q[i] <= '0;
      endcase
    end
  end

  // OUTPUTS
  assign out_g   = g_q;
  assign out_s   = s_q;
  assign out_rho = rho_q;
  assign out_mu  = mu_q;

endmodule
