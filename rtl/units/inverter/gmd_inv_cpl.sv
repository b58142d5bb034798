// Coupling terms lambda [P^-1]_kj and their shift.
module gmd_inv_cpl
  import gmd_pkg::*;
  import gmd_ldl_pkg::bitlen;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned PAIRS       = pair_count(NUM_STREAMS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,        // PERIOD cycles apart
    input  cmant_t [       PAIRS-1:0]                 in_pair,         // held PERIOD cycles
    input  mexp_t  [       PAIRS-1:0]                 in_pair_x,       // held PERIOD cycles
    input  logic   [         P_W-1:0]                 in_lambda,
    input  logic   [STREAM_CNT_W-1:0]                 in_num_streams,
    output logic                                      out_valid,
    output logic   [    CPL_SH_W-1:0]                 out_c_sh,
    output logic   [       PAIRS-1:0][CPL_PAIR_W-1:0] out_pair         // real part low
);

  localparam int unsigned COMPS = 2 * PAIRS;
  localparam int unsigned LANES = (COMPS + PERIOD - 1) / PERIOD;
  localparam int unsigned SLOTS = (COMPS + LANES - 1) / LANES;
  localparam int unsigned LM_W = INV_MANT_W + P_W + 1;  // lambda times a mantissa
  localparam int unsigned LM_FRAC = P_FRAC + INV_FRAC;
  localparam int unsigned SH_MAX = 2 ** CPL_SH_W - 1;
  localparam int unsigned W_SHIFT = LM_FRAC - CPL_W - SH_MAX - 1;  // keeps one rounding bit
  localparam int unsigned W_W = CPL_W + SH_MAX + 1;
  localparam int unsigned LEN_W = gmd_ldl_pkg::SHIFT_W;
  localparam int unsigned SHIFT_W = INV_EXP_W + 2;
  localparam int unsigned T_STORE = 4;  // lane result written, group c at T_STORE + c
  localparam int unsigned T_FINAL = PERIOD + T_STORE;
  localparam int unsigned T_OUT = T_FINAL + 8;  // held until the post-processing answers
  localparam int unsigned LAST = CPL_LATENCY;

  if (CPL_LATENCY != T_OUT + 1) begin : g_latency_check
    $error("CPL_LATENCY does not match the coupling pipeline");
  end

  typedef logic [LEN_W-1:0] len_t;
  typedef logic signed [W_W-1:0] store_t;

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

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lambda_q <= in_lambda;
      count_q  <= in_num_streams;
    end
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

    // Four partial products, because the high half of lambda drove the whole 24-bit row of a
    // two-part product and missed the clock. The latency does not change.
    gmd_ldl_mul #(
        .A_W    (INV_MANT_W),
        .B_W    (P_W + 1),
        .IN_REG (1'b1),
        .SPLIT_A(1'b1)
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
  logic        [CPL_SH_W-1:0]            c_sh;
  logic signed [   COMPS-1:0][CPL_W-1:0] mant;
  logic        [CPL_SH_W-1:0]            c_sh_now;

  assign c_sh_now = (LAST_BYPASS && group_sh < run_sh) ? group_sh : run_sh;

  always_ff @(posedge clk) begin
    if (slot[T_FINAL]) begin
      c_sh <= c_sh_now;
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

  // RESULTS
  always_ff @(posedge clk) begin
    if (slot[T_OUT]) begin
      out_c_sh <= c_sh;
      for (int unsigned p = 0; p < PAIRS; p++) out_pair[p] <= {mant[2*p+1], mant[2*p]};
    end
  end

endmodule
