// Soft means and variances of every stream of a vector from its prior record.
module gmd_soft_sym
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic           clk,
    input logic           rst_n,
          gmd_det_if.dst  det,
          gmd_soft_if.src symbols  // soft is a keyword
);

  localparam int unsigned LANES = NUM_STREAMS / 2;  // streams of one half, one half per cycle
  localparam int unsigned AXES = 2;
  localparam int unsigned MAG_W = LLR_W - 1;  // |L|, -128 read as -127
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned INDEX_MAX = 511;
  localparam int unsigned SCALED_W = MAG_W + R_LS_W;  // |L| R_ls + 2^13
  localparam int unsigned SCALED_FRAC = 14;
  localparam int unsigned MU_W = 21;
  localparam int unsigned SIGMA2_W = 25;
  localparam int unsigned K1_W = 20;
  localparam int unsigned K2_W = 24;
  localparam int unsigned MEAN_PROD_W = MU_W + K1_W + 1;
  localparam int unsigned K2_PART_W = K2_W / 2;
  localparam int unsigned SIGMA2_LOW_W = 13;
  localparam int unsigned VAR_PROD_W = SIGMA2_LOW_W + K2_PART_W;
  localparam int unsigned VAR_SUM_W = SIGMA2_W + K2_W + 1;
  localparam int unsigned MEAN_SHIFT = 21;
  localparam int unsigned VAR_SHIFT = 25;
  localparam logic [MEAN_PROD_W-1:0] MEAN_HALF = MEAN_PROD_W'(1) << (MEAN_SHIFT - 1);
  localparam logic [VAR_SUM_W-1:0] VAR_HALF = VAR_SUM_W'(1) << (VAR_SHIFT - 1);
  localparam int unsigned LATENCY = SOFT_LATENCY;
  localparam int unsigned AXIS_LATENCY = 10;  // gmd_soft_axis, table index to mu and sigma^2
  localparam logic [VAR_W-1:0] VAR_ONE = VAR_W'(1) << VAR_FRAC;

  // NORMALIZATION CONSTANTS
  // Indexed by the axis bits, zero where the stream is silent.
  localparam logic [K1_W-1:0] K1[8] = '{
      20'd0,
      20'd741455,
      20'd331589,
      20'd161799,
      20'd80422,
      20'd40152,
      20'd0,
      20'd0
  };

  localparam logic [K2_W-1:0] K2[8] = '{
      24'd0,
      24'd8388608,
      24'd1677722,
      24'd399458,
      24'd98690,
      24'd24600,
      24'd0,
      24'd0
  };

  typedef logic [MAX_AXIS_BITS-1:0][MAG_W-1:0] axis_mag_t;
  typedef logic [MAX_AXIS_BITS-1:0][SCALED_W-1:0] axis_scaled_t;
  typedef logic [MAX_AXIS_BITS-1:0][INDEX_W-1:0] axis_index_t;

  logic [LATENCY-1:0] valid_q;

  logic half_q;
  logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] prior_q;
  logic [LANES-1:0][QAM_W-1:0] qam_q;
  logic [STREAM_CNT_W-1:0] num_streams_q;
  logic [LLR_SCALE_W-1:0] llr_scale_q;

  axis_mag_t [LANES-1:0][AXES-1:0] magnitude;
  logic [LANES-1:0][AXES-1:0][MAX_AXIS_BITS-1:0] negative;
  logic [LANES-1:0][2:0] axis_bits;
  axis_mag_t [LANES-1:0][AXES-1:0] magnitude_q;
  logic [LANES-1:0][AXES-1:0][MAX_AXIS_BITS-1:0] negative_q;
  logic [LANES-1:0][2:0] axis_bits_q;
  logic [R_LS_W-1:0] r_ls_q;

  axis_scaled_t [LANES-1:0][AXES-1:0] scaled_q;
  logic [LANES-1:0][AXES-1:0][MAX_AXIS_BITS-1:0] scaled_negative_q;
  logic [LANES-1:0][2:0] scaled_axis_bits_q;
  axis_index_t [LANES-1:0][AXES-1:0] index;

  logic [LANES-1:0][AXES-1:0][MU_W-1:0] mu;
  logic [LANES-1:0][AXES-1:0][SIGMA2_W-1:0] sigma2;

  logic [AXIS_LATENCY-2:0][LANES-1:0][2:0] code_delay_q;
  logic [LANES-1:0][AXES-1:0][K1_W-1:0] k1_q;  // a copy per axis
  logic [LANES-1:0][AXES-1:0][K2_W-1:0] k2_q;
  logic [LANES-1:0] axis_silent_q;

  logic [LANES-1:0][AXES-1:0][MEAN_PROD_W-1:0] mean_prod;
  logic [LANES-1:0][AXES-1:0][1:0][1:0][VAR_PROD_W-1:0] var_prod;  // [sigma^2 half][K2 half]
  logic [LANES-1:0][AXES-1:0][1:0][VAR_SUM_W-1:0] var_part;
  logic [LANES-1:0] silent_q;

  logic [LANES-1:0][2*XBAR_W-1:0] xbar_q;
  logic [LANES-1:0][VAR_W-1:0] variance_q;
  logic [LANES-1:0][2*XBAR_W-1:0] hold_xbar_q;
  logic [LANES-1:0][VAR_W-1:0] hold_variance_q;

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], det.valid && !det.half};
    end
  end

  // INPUT STAGE
  // The prior record is the same on both halves, and each half brings in the rows of its own
  // streams.
  always_ff @(posedge clk) begin
    half_q        <= det.half;
    num_streams_q <= det.tag.num_streams;
    llr_scale_q   <= det.tag.llr_scale;
    for (int l = 0; l < LANES; l++) begin
      prior_q[l] <= det.half ? det.prior[LANES+l] : det.prior[l];
      qam_q[l]   <= det.half ? det.tag.qam[LANES+l] : det.tag.qam[l];
    end
  end

  // BIT ORDER AND MAGNITUDES
  // Bit k of an axis with c bits sits in lane c - 1 - k of the I axis and 2c - 1 - k of the Q axis.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      automatic logic [2:0] code = qam_axis_bits(qam_q[l]);
      automatic int unsigned stream = (half_q ? LANES : 0) + l;
      axis_bits[l] = (stream < int'(num_streams_q)) ? code : 3'd0;
      for (int a = 0; a < AXES; a++) begin
        for (int k = 0; k < MAX_AXIS_BITS; k++) begin
          automatic logic signed [LLR_W-1:0] prior = '0;
          for (int c = 1; c <= MAX_AXIS_BITS; c++) begin
            if (code == 3'(c) && k < c) prior = prior_q[l][(a+1)*c-1-k];
          end
          negative[l][a][k] = prior[LLR_W-1];
          if (prior == -128) magnitude[l][a][k] = MAG_W'(127);
          else if (prior[LLR_W-1]) magnitude[l][a][k] = MAG_W'(-prior);
          else magnitude[l][a][k] = MAG_W'(prior);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    magnitude_q <= magnitude;
    negative_q  <= negative;
    axis_bits_q <= axis_bits;
    r_ls_q      <= R_LS_TABLE[llr_scale_q];
  end

  // NATURAL UNITS
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int a = 0; a < AXES; a++) begin
        for (int k = 0; k < MAX_AXIS_BITS; k++) begin
          scaled_q[l][a][k] <= SCALED_W'(magnitude_q[l][a][k]) * SCALED_W'(r_ls_q)
                             + (SCALED_W'(1) << (SCALED_FRAC - 1));
        end
      end
    end
    scaled_negative_q  <= negative_q;
    scaled_axis_bits_q <= axis_bits_q;
  end

  // TABLE INDEX
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int a = 0; a < AXES; a++) begin
        for (int k = 0; k < MAX_AXIS_BITS; k++) begin
          if (scaled_q[l][a][k] >= SCALED_W'(INDEX_MAX + 1) << SCALED_FRAC) begin
            index[l][a][k] = INDEX_W'(INDEX_MAX);
          end else begin
            index[l][a][k] = scaled_q[l][a][k][SCALED_FRAC+:INDEX_W];
          end
        end
      end
    end
  end

  // AXIS MEANS AND VARIANCES
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar a = 0; a < AXES; a++) begin : g_axis
      gmd_soft_axis u_axis (
          .clk         (clk),
          .in_index    (index[l][a]),
          .in_negative (scaled_negative_q[l][a]),
          .in_axis_bits(scaled_axis_bits_q[l]),
          .out_mu      (mu[l][a]),
          .out_sigma2  (sigma2[l][a])
      );
    end
  end

  // CONSTANTS BY STREAM
  // The constants are looked up a cycle ahead of their products, off the multipliers' paths.
  always_ff @(posedge clk) begin
    code_delay_q[0] <= scaled_axis_bits_q;
    for (int d = 1; d < AXIS_LATENCY - 1; d++) code_delay_q[d] <= code_delay_q[d-1];
    for (int l = 0; l < LANES; l++) begin
      for (int a = 0; a < AXES; a++) begin
        k1_q[l][a] <= K1[code_delay_q[AXIS_LATENCY-2][l]];
        k2_q[l][a] <= K2[code_delay_q[AXIS_LATENCY-2][l]];
      end
      axis_silent_q[l] <= code_delay_q[AXIS_LATENCY-2][l] == 3'd0;
    end
  end

  // NORMALIZATION PRODUCTS
  // sigma^2 K2 is formed as four quarter products, summed in the rounding stage, because whole
  // products of 25 x 24 and 25 x 12 bits missed the ideal clock.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int a = 0; a < AXES; a++) begin
        mean_prod[l][a] <= MEAN_PROD_W'($signed(mu[l][a])) * $signed({1'b0, k1_q[l][a]});
        var_prod[l][a][0][0] <= sigma2[l][a][SIGMA2_LOW_W-1:0] * k2_q[l][a][K2_PART_W-1:0];
        var_prod[l][a][0][1] <= sigma2[l][a][SIGMA2_LOW_W-1:0] * k2_q[l][a][K2_W-1:K2_PART_W];
        var_prod[l][a][1][0] <= VAR_PROD_W'(sigma2[l][a][SIGMA2_W-1:SIGMA2_LOW_W])
                              * VAR_PROD_W'(k2_q[l][a][K2_PART_W-1:0]);
        var_prod[l][a][1][1] <= VAR_PROD_W'(sigma2[l][a][SIGMA2_W-1:SIGMA2_LOW_W])
                              * VAR_PROD_W'(k2_q[l][a][K2_W-1:K2_PART_W]);
      end
    end
    silent_q <= axis_silent_q;
  end

  // ROUNDING
  // Each axis's quarter products are put in place for one sum with the other axis.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int a = 0; a < AXES; a++) begin
        var_part[l][a][0] = VAR_SUM_W'(var_prod[l][a][0][0])
                          + (VAR_SUM_W'(var_prod[l][a][0][1]) << K2_PART_W);
        var_part[l][a][1] = (VAR_SUM_W'(var_prod[l][a][1][0]) << SIGMA2_LOW_W)
                          + (VAR_SUM_W'(var_prod[l][a][1][1]) << (SIGMA2_LOW_W + K2_PART_W));
      end
    end
  end

  // x_bar keeps only bits below the sign of its product, so a logical shift serves.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (silent_q[l]) begin
        xbar_q[l]     <= '0;
        variance_q[l] <= VAR_ONE;
      end else begin
        for (int a = 0; a < AXES; a++) begin
          xbar_q[l][a*XBAR_W+:XBAR_W] <= XBAR_W'((mean_prod[l][a] + MEAN_HALF) >> MEAN_SHIFT);
        end
        variance_q[l] <= VAR_W'((var_part[l][0][0] + var_part[l][0][1] + var_part[l][1][0]
                                 + var_part[l][1][1] + VAR_HALF) >> VAR_SHIFT);
      end
    end
  end

  // HALF 0 HOLD
  always_ff @(posedge clk) begin
    hold_xbar_q     <= xbar_q;
    hold_variance_q <= variance_q;
  end

  assign symbols.valid = valid_q[LATENCY-1];

  for (genvar l = 0; l < LANES; l++) begin : g_out
    assign symbols.xbar[l]           = hold_xbar_q[l];
    assign symbols.variance[l]       = hold_variance_q[l];
    assign symbols.xbar[LANES+l]     = xbar_q[l];
    assign symbols.variance[LANES+l] = variance_q[l];
  end

endmodule
