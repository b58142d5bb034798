// Pivot clamp and ill-conditioning test of one elimination step.
module gmd_ldl_pivot
  import gmd_pkg::ILL_SHIFT_W;
  import gmd_ldl_pkg::*;
(
    input  logic                          clk,
    input  logic signed [        S_W-1:0] pivot_raw,  // Re S_jj at the working scale
    input  logic        [      LAM_W-1:0] lambda,
    input  logic                          pad,
    input  logic        [ILL_SHIFT_W-1:0] ill_shift,
    output logic        [        P_W-1:0] pivot,      // one cycle later
    output logic                          ill
);

  localparam int unsigned THR_W = LAM_W + (1 << ILL_SHIFT_W);

  logic        [THR_W-1:0] threshold;
  logic        [  P_W-1:0] floor_value;
  logic signed [  THR_W:0] raw_wide;

  assign threshold = THR_W'(lambda) << ill_shift;
  assign floor_value = (pad || lambda == '0) ? P_W'(1) : lambda;
  assign raw_wide = (THR_W + 1)'(pivot_raw);

  always_ff @(posedge clk) begin
    ill <= !pad && (raw_wide < $signed({1'b0, threshold}));
    if (pivot_raw < $signed({1'b0, floor_value})) pivot <= floor_value;
    else pivot <= P_W'(pivot_raw);
  end

endmodule
