// Nearest level of each Gray label partition for one constellation axis.
module gmd_demap_axis
  import gmd_pkg::*;
#(
    parameter int unsigned Z_W = 19,  // grid value, Q9.10
    parameter int unsigned Z_FRAC = 10,
    parameter int unsigned LEVEL_W = 7  // signed amplitude, sum or difference of two levels
) (
    input  logic                      clk,
    input  logic signed [    Z_W-1:0] in_z,
    input  logic        [        2:0] in_axis_bits,
    output logic signed [    Z_W-1:0] out_z,
    output logic signed [LEVEL_W-1:0] out_diff    [MAX_AXIS_BITS],  // a0 - a1 per label bit
    output logic signed [LEVEL_W-1:0] out_sum     [MAX_AXIS_BITS]   // a0 + a1 per label bit
);

  localparam int unsigned INDEX_W = MAX_AXIS_BITS;
  localparam int unsigned COARSE_W = Z_W - Z_FRAC;  // integer part of the grid value
  localparam int unsigned RUN_W = INDEX_W + 1;
  localparam int unsigned POS_W = INDEX_W + 4;  // signed grid positions up to 4M

  logic        [   INDEX_W:0] levels;
  logic signed [  COARSE_W:0] levels_signed;
  logic signed [  COARSE_W:0] coarse_shifted;

  logic signed [     Z_W-1:0] near_z;
  logic        [ INDEX_W-1:0] near_index;
  logic        [   INDEX_W:0] near_levels;

  logic signed [COARSE_W-1:0] near_coarse;

  assign levels = (INDEX_W + 1)'(1) << in_axis_bits;
  assign levels_signed = $signed((COARSE_W + 1)'(levels));

  // NEAREST LEVEL
  // The index is floor((Z + M) / 2) on the integer part of Z, clamped to the grid.
  assign coarse_shifted = ((COARSE_W + 1)'($signed(in_z[Z_W-1:Z_FRAC])) + levels_signed) >>> 1;

  always_ff @(posedge clk) begin
    near_z      <= in_z;
    near_levels <= levels;
    if (coarse_shifted < 0) near_index <= '0;
    else if (coarse_shifted >= levels_signed) near_index <= INDEX_W'(levels - 1'b1);
    else near_index <= INDEX_W'(coarse_shifted);
  end

  assign near_coarse = near_z[Z_W-1:Z_FRAC];

  // OTHER PARTITION PER LABEL BIT
  // Bit p of the label is bit 0 of the run index r = (i + 2^p) >> (p + 1). Each run is
  // bounded by r 2^(p+1) - 2^p and r 2^(p+1) + 2^p - 1, clipped to the grid, and the
  // nearest level of the other partition sits just outside the run on the side of Z.
  for (genvar p = 0; p < MAX_AXIS_BITS; p++) begin : g_bit
    logic        [  RUN_W-1:0] run;
    logic                      bit_value;
    logic                      first_run;
    logic                      last_run;
    logic signed [  POS_W-1:0] center;
    logic signed [LEVEL_W-1:0] other;
    logic signed [LEVEL_W-1:0] nearest;
    logic signed [LEVEL_W-1:0] level0;
    logic signed [LEVEL_W-1:0] level1;

    always_comb begin
      run = (RUN_W'(near_index) + RUN_W'(2 ** p)) >> (p + 1);
      bit_value = run[0];
      first_run = (run == '0);
      last_run = ((POS_W'(run) << (p + 1)) + POS_W'(2 ** p)) >= POS_W'(near_levels);
      center = (POS_W'(run) << (p + 2)) - POS_W'(near_levels);
      nearest = LEVEL_W'((POS_W'(near_index) << 1) - POS_W'(near_levels) + POS_W'(1));

      if (first_run) other = LEVEL_W'(center + POS_W'(2 ** (p + 1) + 1));
      else if (last_run) other = LEVEL_W'(center - POS_W'(2 ** (p + 1) + 1));
      else if (POS_W'(near_coarse) < center) other = LEVEL_W'(center - POS_W'(2 ** (p + 1) + 1));
      else other = LEVEL_W'(center + POS_W'(2 ** (p + 1) + 1));

      if (bit_value) begin
        level0 = other;
        level1 = nearest;
      end else begin
        level0 = nearest;
        level1 = other;
      end
    end

    always_ff @(posedge clk) begin
      out_diff[p] <= level0 - level1;
      out_sum[p]  <= level0 + level1;
    end
  end

  always_ff @(posedge clk) begin
    out_z <= near_z;
  end

endmodule
