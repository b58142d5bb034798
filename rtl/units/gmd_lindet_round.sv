// Power-of-two scaling with round half up and saturation, in two stages or one.
module gmd_lindet_round #(
    parameter int unsigned IN_W = 36,
    parameter int unsigned OUT_W = 24,
    parameter int unsigned SHIFT_W = 8,
    parameter bit SYMMETRIC = 1'b0,  // saturate to +-(2^(OUT_W-1) - 1)
    parameter bit GUARD_REG = 1'b1  // 0 puts both stages in one cycle
) (
    input  logic                      clk,
    input  logic signed [   IN_W-1:0] in_value,
    input  logic signed [SHIFT_W-1:0] in_shift,  // result is in_value * 2^in_shift
    output logic signed [  OUT_W-1:0] out_value
);

  localparam int unsigned GUARD_W = OUT_W + 2;
  localparam int unsigned WIDE_W = IN_W + OUT_W + 2;
  localparam int unsigned COUNT_W = $clog2(WIDE_W) + 1;
  localparam int signed MAX_LEFT = OUT_W + 1;
  localparam int signed MAX_RIGHT = IN_W;
  localparam logic signed [GUARD_W-1:0] GUARD_MAX = {1'b0, {(GUARD_W - 1) {1'b1}}};
  localparam logic signed [GUARD_W-1:0] GUARD_MIN = {1'b1, {(GUARD_W - 1) {1'b0}}};
  localparam logic signed [OUT_W:0] OUT_MAX = {2'b00, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W:0] OUT_MIN = SYMMETRIC ? -OUT_MAX : {2'b11, {(OUT_W - 1) {1'b0}}};

  logic signed [  SHIFT_W:0] guard_shift;
  logic        [COUNT_W-1:0] left_count;
  logic        [COUNT_W-1:0] right_count;
  logic signed [ WIDE_W-1:0] wide;
  logic signed [GUARD_W-1:0] guard;
  logic signed [  GUARD_W:0] rounded;

  // GUARD STAGE
  // Shifts past the clamps give the same result: every nonzero value saturates on the left,
  // and on the right the guard value is 0 or -1, which rounds to 0.
  assign guard_shift = (SHIFT_W + 1)'(in_shift) + (SHIFT_W + 1)'(1);

  always_comb begin
    left_count  = '0;
    right_count = '0;
    if (guard_shift >= 0) begin
      left_count = (int'(guard_shift) > MAX_LEFT) ? COUNT_W'(MAX_LEFT) : COUNT_W'(guard_shift);
    end else begin
      right_count = (-int'(guard_shift) > MAX_RIGHT) ? COUNT_W'(MAX_RIGHT) : COUNT_W'(-guard_shift);
    end
    wide = (WIDE_W'(in_value) <<< left_count) >>> right_count;
  end

  logic signed [GUARD_W-1:0] guard_next;

  always_comb begin
    if (wide > WIDE_W'(GUARD_MAX)) guard_next = GUARD_MAX;
    else if (wide < WIDE_W'(GUARD_MIN)) guard_next = GUARD_MIN;
    else guard_next = GUARD_W'(wide);
  end

  if (GUARD_REG) begin : g_guard_reg
    always_ff @(posedge clk) guard <= guard_next;
  end else begin : g_guard_comb
    assign guard = guard_next;
  end

  // ROUND STAGE
  assign rounded = ((GUARD_W + 1)'(guard) + (GUARD_W + 1)'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (rounded > (GUARD_W + 1)'(OUT_MAX)) out_value <= OUT_W'(OUT_MAX);
    else if (rounded < (GUARD_W + 1)'(OUT_MIN)) out_value <= OUT_W'(OUT_MIN);
    else out_value <= OUT_W'(rounded);
  end

endmodule
