// Coupling terms lambda [P^-1]_kj, their shift and the filtered noise of every stream.
module gmd_inv_cpl
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned PAIRS       = pair_count(NUM_STREAMS)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   in_valid,        // PERIOD cycles apart
    input  cmant_t  [       PAIRS-1:0]                             in_pair,         // held PERIOD cycles
    input  mexp_t   [       PAIRS-1:0]                             in_pair_x,       // held PERIOD cycles
    input  logic    [         P_W-1:0]                             in_lambda,
    input  logic    [STREAM_CNT_W-1:0]                             in_num_streams,
    input  logic    [ NUM_STREAMS-1:0][gmd_ldl_pkg::POST_TW_W-1:0] in_tw,           // from gmd_inv_post
    output logic                                                   out_valid,
    output logic    [    CPL_SH_W-1:0]                             out_c_sh,
    output logic    [       PAIRS-1:0][            CPL_PAIR_W-1:0] out_pair,        // real part low
    output ufloat_t [ NUM_STREAMS-1:0]                             out_noise
);

  localparam int unsigned COMPS = 2 * PAIRS;
  localparam int unsigned LANES = (COMPS + PERIOD - 1) / PERIOD;
  localparam int unsigned SLOTS = (COMPS + LANES - 1) / LANES;
  localparam int unsigned TW_W = gmd_ldl_pkg::POST_TW_W;
  localparam int unsigned LM_W = INV_MANT_W + P_W + 1;  // lambda times a mantissa
  localparam int unsigned LM_FRAC = P_FRAC + INV_FRAC;
  localparam int unsigned SH_MAX = 2 ** CPL_SH_W - 1;
  localparam int unsigned W_SHIFT = LM_FRAC - CPL_W - SH_MAX - 1;  // keeps one rounding bit
  localparam int unsigned W_W = CPL_W + SH_MAX + 1;
  localparam int unsigned LEN_W = 7;
  localparam int unsigned SHIFT_W = INV_EXP_W + 2;
  localparam int unsigned SQ_W = 2 * CPL_W - 1;
  localparam int unsigned MAG_W = SQ_W + 1;
  localparam int unsigned COUPLED_W = MAG_W + $clog2(NUM_STREAMS);
  localparam int unsigned NOISE_FRAC = 80;
  localparam int unsigned SCALED_W = COUPLED_W + NOISE_FRAC - 2 * CPL_W;
  localparam int unsigned DIFF_W = SCALED_W + 1;
  localparam int unsigned N_W = DIFF_W - 1;
  localparam int unsigned T_STORE = 4;  // lane result written, group c at T_STORE + c
  localparam int unsigned T_FINAL = PERIOD + T_STORE;
  localparam int unsigned T_OUT = T_FINAL + 8;  // the noise takes 8 stages after the mantissas
  localparam int unsigned LAST = CPL_LATENCY;
  localparam ufloat_t UF_MAX = '{exp: 6'sd31, mant: 16'hffff};

  if (CPL_LATENCY != T_OUT + 1) begin : g_latency_check
    $error("CPL_LATENCY does not match the coupling pipeline");
  end
  if (gmd_ldl_pkg::POST_TW_LATENCY + (NUM_STREAMS + gmd_ldl_pkg::POST_LANES - 1) /
      gmd_ldl_pkg::POST_LANES - 1 > T_FINAL ||
      gmd_ldl_pkg::POST_TW_LATENCY + PERIOD - 1 < T_FINAL) begin : g_tw_check
    $error("t (1 - t) of the post-processing is not in place when it is taken");
  end

  typedef logic [LEN_W-1:0] len_t;
  typedef logic signed [W_W-1:0] store_t;

  function automatic len_t bitlen(input logic [127:0] value);
    len_t length;
    length = '0;
    for (int b = 0; b < 128; b++) begin
      if (value[b]) length = LEN_W'(b + 1);
    end
    return length;
  endfunction

  // SLOT TIMING
  logic [LAST:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) slot[LAST:1] <= '0;
    else slot[LAST:1] <= slot[LAST-1:0];
  end

  assign slot[0]   = in_valid;
  assign out_valid = slot[CPL_LATENCY];

  // HELD INPUTS
  logic [         P_W-1:0] lambda_q;
  logic [STREAM_CNT_W-1:0] count_q;
  logic [STREAM_CNT_W-1:0] count_late;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lambda_q <= in_lambda;
      count_q  <= in_num_streams;
    end
    if (slot[PERIOD-1]) count_late <= count_q;
  end

  // COMPONENTS
  // Component 2p is the real part of pair p and 2p + 1 its imaginary part. A pair that names an
  // unused stream enters as zero.
  logic [STREAM_CNT_W-1:0]                 count_now;
  logic [       PAIRS-1:0]                 pair_used;
  logic [       COMPS-1:0][INV_MANT_W-1:0] comp_mant;

  assign count_now = slot[0] ? in_num_streams : count_q;

  always_comb begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      for (int unsigned j = k + 1; j < NUM_STREAMS; j++) begin
        pair_used[pair_index(k, j, NUM_STREAMS)] = j < int'(count_now);
      end
    end
    for (int unsigned p = 0; p < PAIRS; p++) begin
      comp_mant[2*p]   = pair_used[p] ? in_pair[p].re : '0;
      comp_mant[2*p+1] = pair_used[p] ? in_pair[p].im : '0;
    end
  end

  // LANES
  store_t [COMPS-1:0]               store;
  logic   [LANES-1:0][CPL_SH_W-1:0] lane_sh;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mant_t lane_mant;
    mexp_t lane_x;

    always_comb begin
      lane_mant = '0;
      lane_x    = '0;
      for (int unsigned c = 0; c < SLOTS; c++) begin
        if (slot[c] && c * LANES + l < COMPS) begin
          lane_mant = comp_mant[c*LANES+l];
          lane_x    = in_pair_x[(c*LANES+l)/2];
        end
      end
    end

    // L m
    logic signed [LM_W-1:0] product;
    mexp_t                  x_d     [3];

    gmd_ldl_mul #(
        .A_W   (INV_MANT_W),
        .B_W   (P_W + 1),
        .IN_REG(1'b1)
    ) u_mul (
        .clk    (clk),
        .a      (lane_mant),
        .b      ($signed({1'b0, slot[0] ? in_lambda : lambda_q})),
        .product(product)
    );

    always_ff @(posedge clk) begin
      x_d[0] <= lane_x;
      x_d[1] <= x_d[0];
      x_d[2] <= x_d[1];
    end

    // MAGNITUDE AND ALIGNMENT SHIFT
    logic        [   LM_W-1:0] magnitude;
    logic signed [   LM_W-1:0] product_q;
    logic signed [SHIFT_W-1:0] align_q;
    logic signed [SHIFT_W-1:0] level_base_q;

    always_ff @(posedge clk) begin
      magnitude    <= product[LM_W-1] ? LM_W'(-product) : LM_W'(product);
      product_q    <= product;
      align_q      <= SHIFT_W'(W_SHIFT) - SHIFT_W'(x_d[2]);
      level_base_q <= SHIFT_W'(LM_FRAC - 1) - SHIFT_W'(x_d[2]);
    end

    // SHIFT BOUND AND STORED VALUE
    // The stored value is floor(L m 2^(x - W_SHIFT)) clamped to W_W bits. Every clamped value
    // still saturates the 10-bit mantissa at any shift, so nothing else is lost.
    localparam int unsigned WIDE_W = LM_W + W_W;
    localparam logic signed [WIDE_W-1:0] W_HI = WIDE_W'(2 ** (W_W - 1) - 1);
    localparam logic signed [WIDE_W-1:0] W_LO = -WIDE_W'(2 ** (W_W - 1));

    logic signed [ WIDE_W-1:0] wide;
    logic signed [SHIFT_W-1:0] bound;
    len_t                      length;

    always_comb begin
      wide = WIDE_W'(product_q);
      if (align_q >= 0) begin
        if (int'(align_q) >= int'(LM_W)) wide = (product_q < 0) ? -1 : 0;
        else wide = wide >>> align_q;
      end else if (-int'(align_q) >= int'(W_W)) begin
        if (product_q < 0) wide = W_LO;
        else if (product_q != 0) wide = W_HI;
      end else begin
        wide = wide <<< (-align_q);
      end
      length = bitlen(128'(magnitude));
      bound  = level_base_q - SHIFT_W'(length);
    end

    always_ff @(posedge clk) begin
      if (magnitude == '0 || int'(bound) >= int'(SH_MAX)) lane_sh[l] <= CPL_SH_W'(SH_MAX);
      else if (int'(bound) < 0) lane_sh[l] <= '0;
      else lane_sh[l] <= CPL_SH_W'(bound);
    end

    for (genvar c = 0; c < SLOTS; c++) begin : g_store
      if (c * LANES + l < COMPS) begin : g_used
        always_ff @(posedge clk) begin
          if (slot[T_STORE+c]) begin
            if (wide > W_HI) store[c*LANES+l] <= W_HI[W_W-1:0];
            else if (wide < W_LO) store[c*LANES+l] <= W_LO[W_W-1:0];
            else store[c*LANES+l] <= wide[W_W-1:0];
          end
        end
      end
    end
  end

  // SUBCARRIER SHIFT
  // The lane bounds trail the stores by one cycle. With a full period of groups the last one
  // is still in the lanes when the mantissas are taken, so it bypasses the running minimum.
  localparam bit LAST_BYPASS = (T_STORE + SLOTS == T_FINAL);

  logic [CPL_SH_W-1:0] group_sh;
  logic [CPL_SH_W-1:0] run_sh;
  logic                fold;

  always_comb begin
    group_sh = lane_sh[0];
    for (int unsigned l = 1; l < LANES; l++) begin
      if (lane_sh[l] < group_sh) group_sh = lane_sh[l];
    end
  end

  assign fold = |slot[T_STORE+2+:SLOTS-1];

  always_ff @(posedge clk) begin
    if (slot[T_STORE+1]) run_sh <= group_sh;
    else if (fold && group_sh < run_sh) run_sh <= group_sh;
  end

  // STORED MANTISSAS
  logic        [    CPL_SH_W-1:0]            c_sh;
  logic signed [       COMPS-1:0][CPL_W-1:0] mant;
  logic        [STREAM_CNT_W-1:0]            count_final;
  logic        [ NUM_STREAMS-1:0][ TW_W-1:0] tw_q;
  logic        [    CPL_SH_W-1:0]            c_sh_now;

  assign c_sh_now = (LAST_BYPASS && group_sh < run_sh) ? group_sh : run_sh;

  always_ff @(posedge clk) begin
    if (slot[T_FINAL]) begin
      c_sh        <= c_sh_now;
      count_final <= count_late;
      for (int unsigned k = 0; k < NUM_STREAMS; k++) tw_q[k] <= in_tw[k];
      for (int unsigned n = 0; n < COMPS; n++) begin
        logic signed [W_W:0] rounded;
        rounded = $signed({store[n][W_W-1], store[n]});
        rounded = rounded >>> (CPL_SH_W'(SH_MAX) - c_sh_now);
        rounded = (rounded + 1) >>> 1;
        if (int'(rounded) > 2 ** (CPL_W - 1) - 1) mant[n] <= CPL_W'(2 ** (CPL_W - 1) - 1);
        else if (int'(rounded) < -(2 ** (CPL_W - 1))) mant[n] <= CPL_W'(-(2 ** (CPL_W - 1)));
        else mant[n] <= rounded[CPL_W-1:0];
      end
    end
  end

  // SQUARED MAGNITUDES
  logic [COMPS-1:0][ SQ_W-1:0] square;
  logic [PAIRS-1:0][MAG_W-1:0] magnitude_sq;

  always_ff @(posedge clk) begin
    for (int unsigned n = 0; n < COMPS; n++) begin
      logic signed [2*CPL_W-1:0] value;
      value = (2 * CPL_W)'($signed(mant[n]));
      square[n] <= SQ_W'(value * value);
    end
    for (int unsigned p = 0; p < PAIRS; p++) begin
      magnitude_sq[p] <= MAG_W'(square[2*p]) + MAG_W'(square[2*p+1]);
    end
  end

  // FILTERED NOISE
  // n_k = t_k (1 - t_k) - sum over j of |c_kj|^2, both with NOISE_FRAC fraction bits
  logic        [NUM_STREAMS-1:0][COUPLED_W-1:0] coupled;
  logic        [NUM_STREAMS-1:0][ SCALED_W-1:0] scaled;
  logic signed [NUM_STREAMS-1:0][   DIFF_W-1:0] diff;
  logic        [NUM_STREAMS-1:0][      N_W-1:0] noise_fix;
  len_t        [NUM_STREAMS-1:0]                noise_len;
  logic        [NUM_STREAMS-1:0][    FMANT_W:0] noise_top;
  len_t        [NUM_STREAMS-1:0]                noise_len_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      logic [COUPLED_W-1:0] total;
      total = '0;
      for (int unsigned j = 0; j < NUM_STREAMS; j++) begin
        if (j < k) total += COUPLED_W'(magnitude_sq[pair_index(j, k, NUM_STREAMS)]);
        else if (j > k) total += COUPLED_W'(magnitude_sq[pair_index(k, j, NUM_STREAMS)]);
      end
      coupled[k] <= total;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      scaled[k] <= SCALED_W'(coupled[k]) << (NOISE_FRAC - 2 * CPL_W - 2 * int'(c_sh));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      diff[k] <= $signed(DIFF_W'(tw_q[k])) - $signed(DIFF_W'(scaled[k]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      if (k < int'(count_final) && $signed(diff[k]) > 0) begin
        noise_fix[k] <= N_W'(diff[k]);
        noise_len[k] <= bitlen(128'(N_W'(diff[k])));
      end else begin
        noise_fix[k] <= '0;
        noise_len[k] <= '0;
      end
    end
  end

  // The top FMANT_W + 1 bits keep one bit for rounding, an exact left shift for short values.
  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
      if (noise_len[k] > len_t'(FMANT_W + 1)) begin
        noise_top[k] <= (FMANT_W + 1)'(noise_fix[k] >> (noise_len[k] - len_t'(FMANT_W + 1)));
      end else begin
        noise_top[k] <= (FMANT_W + 1)'(noise_fix[k] << (len_t'(FMANT_W + 1) - noise_len[k]));
      end
      noise_len_q[k] <= noise_len[k];
    end
  end

  // RESULTS
  always_ff @(posedge clk) begin
    if (slot[T_OUT]) begin
      out_c_sh <= c_sh;
      for (int unsigned p = 0; p < PAIRS; p++) out_pair[p] <= {mant[2*p+1], mant[2*p]};
      for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
        logic        [FMANT_W:0] rounded;
        logic signed [LEN_W+1:0] exponent;
        rounded  = (FMANT_W + 1)'(((FMANT_W + 2)'(noise_top[k]) + 1'b1) >> 1);
        exponent = $signed({2'b0, noise_len_q[k]}) - (LEN_W + 2)'(NOISE_FRAC + 1);
        if (rounded[FMANT_W]) begin
          rounded  = (FMANT_W + 1)'(2 ** (FMANT_W - 1));
          exponent = exponent + 1'b1;
        end
        if (noise_len_q[k] == '0 || int'(exponent) < -32) out_noise[k] <= '0;
        else if (int'(exponent) > 31) out_noise[k] <= UF_MAX;
        else begin
          out_noise[k].exp  <= FEXP_W'(exponent);
          out_noise[k].mant <= rounded[FMANT_W-1:0];
        end
      end
    end
  end

endmodule
