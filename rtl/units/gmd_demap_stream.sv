// Max-log LLRs of one stream, from its unbiased estimate and SINR.
module gmd_demap_stream
  import gmd_pkg::*;
(
    input  logic                                      clk,
    input  logic signed [       EST_W-1:0]            in_est_re,     // input cycle, not registered
    input  logic signed [       EST_W-1:0]            in_est_im,
    input  ufloat_t                                   in_sinr,
    input  logic        [             2:0]            in_axis_bits,  // 0 for a silent stream
    input  logic        [ LLR_SCALE_W-1:0]            in_llr_scale,
    output logic        [MAX_SYM_BITS-1:0][LLR_W-1:0] out_llr
);

  localparam int unsigned RECIP_W = 16;  // 1/k_mod, U5.11
  localparam int unsigned GRID_PROD_W = EST_W + RECIP_W + 1;
  localparam int unsigned RECIP_HALF_W = RECIP_W / 2;
  localparam int unsigned GRID_PART_W = EST_W + RECIP_HALF_W + 1;
  localparam int unsigned GRID_SHIFT = EST_FRAC + 11 - 10;
  localparam int unsigned Z_W = 19;  // grid value, Q9.10
  localparam int unsigned Z_FRAC = 10;
  localparam int unsigned LEVEL_W = 7;
  localparam int unsigned GAIN_W = 2 * FMANT_W;
  localparam int unsigned SCALE_W = FMANT_W + LLR_SCALE_W;
  localparam int unsigned COUNT_W = $clog2(SCALE_W) + 1;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned OFFSET_W = Z_W + 1;  // Z - 1024 (a0 + a1) / 2
  localparam int unsigned METRIC_W = 24;  // L_p / 4, below 2^22 in magnitude
  localparam int unsigned PRODUCT_W = METRIC_W + WEIGHT_W;
  localparam int unsigned WEIGHT_HALF_W = WEIGHT_W / 2;
  localparam int unsigned METRIC_HALF_W = METRIC_W / 2;
  localparam int unsigned PARTIAL_W = METRIC_HALF_W + WEIGHT_HALF_W + 1;
  localparam int unsigned PAIR_W = METRIC_HALF_W + WEIGHT_W + 1;
  localparam int unsigned METRIC_SCALE_LOG2 = 2;
  localparam int unsigned BIT_SLOTS = 8;

  typedef enum logic {
    AXIS_I = 1'b0,
    AXIS_Q = 1'b1
  } axis_e;

  // CONSTANT TABLES
  // Indexed by the axis bits c, with zeros for a silent stream and the unused codes.
  localparam logic [RECIP_W-1:0] RECIP_KMOD[8] = '{
      16'd0,
      16'd2896,
      16'd6476,
      16'd13273,
      16'd26703,
      16'd53484,
      16'd0,
      16'd0
  };

  localparam logic [FMANT_W-1:0] KMOD_SQ_MANT[8] = '{
      16'd0,
      16'd32768,
      16'd52429,
      16'd49932,
      16'd49345,
      16'd49200,
      16'd0,
      16'd0
  };

  localparam logic signed [FEXP_W-1:0] KMOD_SQ_EXP[8] = '{
      6'sd0,
      -6'sd16,
      -6'sd19,
      -6'sd21,
      -6'sd23,
      -6'sd25,
      6'sd0,
      6'sd0
  };

  function automatic logic [COUNT_W-1:0] leading_zeros(input logic [SCALE_W-1:0] value);
    for (int b = SCALE_W - 1; b >= 0; b--) begin
      if (value[b]) return COUNT_W'(SCALE_W - 1 - b);
    end
    return COUNT_W'(SCALE_W);
  endfunction

  logic signed [      EST_W-1:0] est_re_q;
  logic signed [      EST_W-1:0] est_im_q;
  logic        [    FMANT_W-1:0] sinr_mant_q;
  logic        [    RECIP_W-1:0] recip_q        [           2];  // one copy per axis
  logic        [    FMANT_W-1:0] kmod_sq_mant_q;

  logic        [            2:0] axis_bits_q    [         1:5];
  logic signed [     FEXP_W-1:0] sinr_exp_q     [         1:4];
  logic        [LLR_SCALE_W-1:0] llr_scale_q    [         1:2];

  logic signed [GRID_PART_W-1:0] grid_low       [           2];  // with the rounding half
  logic signed [GRID_PART_W-1:0] grid_high      [           2];
  logic        [    FMANT_W-1:0] gain;

  logic signed [        Z_W-1:0] z_re;
  logic signed [        Z_W-1:0] z_im;
  logic        [    SCALE_W-1:0] scale;

  logic        [    SCALE_W-1:0] scale_q;
  logic        [    COUNT_W-1:0] zeros;

  logic        [   WEIGHT_W-1:0] weight_q       [         5:7];
  logic signed [    SHIFT_W-1:0] shift_q        [        5:10];

  logic signed [        Z_W-1:0] axis_z         [           2];
  logic signed [    LEVEL_W-1:0] axis_diff      [           2] [MAX_AXIS_BITS];
  logic signed [    LEVEL_W-1:0] axis_sum       [           2] [MAX_AXIS_BITS];

  // Label bit tables padded to the reach of a 3-bit index
  logic signed [    LEVEL_W-1:0] diff_table     [           2] [    BIT_SLOTS];
  logic signed [    LEVEL_W-1:0] sum_table      [           2] [    BIT_SLOTS];

  logic signed [    LEVEL_W-1:0] lane_diff      [MAX_SYM_BITS];
  logic signed [   OFFSET_W-1:0] lane_offset    [MAX_SYM_BITS];
  logic signed [   METRIC_W-1:0] metric         [MAX_SYM_BITS];
  logic signed [  PARTIAL_W-1:0] partial        [MAX_SYM_BITS] [2][2];  // metric half, weight half
  logic signed [     PAIR_W-1:0] pair_low       [MAX_SYM_BITS];
  logic signed [     PAIR_W-1:0] pair_high      [MAX_SYM_BITS];
  logic signed [  PRODUCT_W-1:0] product        [MAX_SYM_BITS];

  // INPUT STAGE
  // The constants are looked up ahead of the input registers to keep the table off the
  // multiplier paths.
  always_ff @(posedge clk) begin
    est_re_q       <= in_est_re;
    est_im_q       <= in_est_im;
    sinr_mant_q    <= in_sinr.mant;
    recip_q[0]     <= RECIP_KMOD[in_axis_bits];
    recip_q[1]     <= RECIP_KMOD[in_axis_bits];
    kmod_sq_mant_q <= KMOD_SQ_MANT[in_axis_bits];
  end

  // SIDEBAND DELAY
  always_ff @(posedge clk) begin
    axis_bits_q[1] <= in_axis_bits;
    sinr_exp_q[1]  <= in_sinr.exp;
    llr_scale_q[1] <= in_llr_scale;
    llr_scale_q[2] <= llr_scale_q[1];
    for (int stage = 2; stage <= 5; stage++) axis_bits_q[stage] <= axis_bits_q[stage-1];
    for (int stage = 2; stage <= 4; stage++) sinr_exp_q[stage] <= sinr_exp_q[stage-1];
  end

  // GRID AND GAIN PRODUCTS
  // The grid product is taken as two products by the halves of 1/k_mod and summed in the
  // rounding stage, because the full 18 x 16 product did not fit one cycle.
  localparam logic signed [GRID_PART_W-1:0] GRID_HALF = 1 <<< (GRID_SHIFT - 1);

  logic signed [EST_W-1:0] est_axis[2];

  assign est_axis[0] = est_re_q;
  assign est_axis[1] = est_im_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      grid_low[a] <= est_axis[a] * $signed({1'b0, recip_q[a][RECIP_HALF_W-1:0]}) + GRID_HALF;
      grid_high[a] <= est_axis[a] * $signed({1'b0, recip_q[a][RECIP_W-1:RECIP_HALF_W]});
    end
    gain <= FMANT_W'((GAIN_W'(sinr_mant_q) * GAIN_W'(kmod_sq_mant_q)) >> FMANT_W);
  end

  // GRID ROUNDING AND LLR SCALE
  logic signed [GRID_PROD_W-1:0] grid_sum[2];

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      grid_sum[a] = (GRID_PROD_W'(grid_high[a]) <<< RECIP_HALF_W) + GRID_PROD_W'(grid_low[a]);
    end
  end

  always_ff @(posedge clk) begin
    z_re  <= Z_W'(grid_sum[0] >>> GRID_SHIFT);
    z_im  <= Z_W'(grid_sum[1] >>> GRID_SHIFT);
    scale <= gain * llr_scale_q[2];
  end

  // NEAREST LEVELS
  gmd_demap_axis #(
      .Z_W    (Z_W),
      .Z_FRAC (Z_FRAC),
      .LEVEL_W(LEVEL_W)
  ) u_axis_i (
      .clk         (clk),
      .in_z        (z_re),
      .in_axis_bits(axis_bits_q[3]),
      .out_z       (axis_z[AXIS_I]),
      .out_diff    (axis_diff[AXIS_I]),
      .out_sum     (axis_sum[AXIS_I])
  );

  gmd_demap_axis #(
      .Z_W    (Z_W),
      .Z_FRAC (Z_FRAC),
      .LEVEL_W(LEVEL_W)
  ) u_axis_q (
      .clk         (clk),
      .in_z        (z_im),
      .in_axis_bits(axis_bits_q[3]),
      .out_z       (axis_z[AXIS_Q]),
      .out_diff    (axis_diff[AXIS_Q]),
      .out_sum     (axis_sum[AXIS_Q])
  );

  // SCALE NORMALIZATION
  always_ff @(posedge clk) begin
    scale_q <= scale;
    zeros   <= leading_zeros(scale);
  end

  always_ff @(posedge clk) begin
    weight_q[5] <= WEIGHT_W'((scale_q << zeros) >> (SCALE_W - WEIGHT_W));
    shift_q[5] <= SHIFT_W'(sinr_exp_q[4]) + SHIFT_W'(KMOD_SQ_EXP[axis_bits_q[4]])
        - SHIFT_W'(zeros) - SHIFT_W'(5 - METRIC_SCALE_LOG2);
    for (int stage = 6; stage <= 7; stage++) weight_q[stage] <= weight_q[stage-1];
    for (int stage = 6; stage <= 10; stage++) shift_q[stage] <= shift_q[stage-1];
  end

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < BIT_SLOTS; p++) begin
        diff_table[a][p] = '0;
        sum_table[a][p]  = '0;
      end
      for (int p = 0; p < MAX_AXIS_BITS; p++) begin
        diff_table[a][p] = axis_diff[a][p];
        sum_table[a][p]  = axis_sum[a][p];
      end
    end
  end

  // LANE ROUTING
  // Lane j carries I-axis bit c-1-j, then Q-axis bit 2c-1-j. A zero difference silences
  // the lanes past 2c and a silent stream, because every later stage keeps zero at zero.
  // Levels are odd, so a0 - a1 and a0 + a1 are even and L_p is 4 (a0 - a1)/2 (Z - 1024 (a0 + a1)/2).
  // We carry L_p / 4 and give the 4 back in the shift count, which keeps the scale
  // multiplier at 24 x 16 bits for timing.
  for (genvar j = 0; j < MAX_SYM_BITS; j++) begin : g_lane
    logic                      used;
    axis_e                     axis;
    logic        [        2:0] bit_index;
    logic signed [LEVEL_W-1:0] diff;  // (a0 - a1) / 2
    logic signed [LEVEL_W-1:0] sum;
    logic signed [    Z_W-1:0] z;

    always_comb begin
      used      = 1'b1;
      axis      = AXIS_I;
      bit_index = '0;
      if (j < int'(axis_bits_q[5])) begin
        bit_index = 3'(int'(axis_bits_q[5]) - 1 - j);
      end else if (j < 2 * int'(axis_bits_q[5])) begin
        axis      = AXIS_Q;
        bit_index = 3'(2 * int'(axis_bits_q[5]) - 1 - j);
      end else begin
        used = 1'b0;
      end
      diff = '0;
      if (used) diff = diff_table[axis][bit_index] >>> 1;
      sum = sum_table[axis][bit_index];
      z   = axis_z[axis];
    end

    always_ff @(posedge clk) begin
      lane_diff[j]   <= diff;
      lane_offset[j] <= OFFSET_W'(z) - (OFFSET_W'(sum >>> 1) <<< Z_FRAC);
    end

    // METRIC AND SCALE PRODUCTS
    // The 24 x 16 scale product is split into four 12 x 8 products, summed over the weight
    // halves and then over the metric halves, because each wider piece was too slow for one
    // cycle. The rounding then takes one stage, so the latency is unchanged.
    logic        [METRIC_HALF_W-1:0] metric_low;
    logic signed [METRIC_HALF_W-1:0] metric_high;
    logic        [WEIGHT_HALF_W-1:0] weight_part[2];

    assign metric_low = metric[j][METRIC_HALF_W-1:0];
    assign metric_high = metric[j][METRIC_W-1:METRIC_HALF_W];
    assign weight_part[0] = weight_q[7][WEIGHT_HALF_W-1:0];
    assign weight_part[1] = weight_q[7][WEIGHT_W-1:WEIGHT_HALF_W];

    always_ff @(posedge clk) begin
      metric[j] <= lane_diff[j] * lane_offset[j];
      for (int w = 0; w < 2; w++) begin
        partial[j][0][w] <= $signed({1'b0, metric_low}) * $signed({1'b0, weight_part[w]});
        partial[j][1][w] <= metric_high * $signed({1'b0, weight_part[w]});
      end
      pair_low[j] <= (PAIR_W'(partial[j][0][1]) <<< WEIGHT_HALF_W) + PAIR_W'(partial[j][0][0]);
      pair_high[j] <= (PAIR_W'(partial[j][1][1]) <<< WEIGHT_HALF_W) + PAIR_W'(partial[j][1][0]);
      product[j] <= (PRODUCT_W'(pair_high[j]) <<< METRIC_HALF_W) + PRODUCT_W'(pair_low[j]);
    end

    gmd_lindet_round #(
        .IN_W     (PRODUCT_W),
        .OUT_W    (LLR_W),
        .SHIFT_W  (SHIFT_W),
        .SYMMETRIC(1'b1),
        .GUARD_REG(1'b0)
    ) u_round (
        .clk      (clk),
        .in_value (product[j]),
        .in_shift (shift_q[10]),
        .out_value(out_llr[j])
    );
  end

endmodule
