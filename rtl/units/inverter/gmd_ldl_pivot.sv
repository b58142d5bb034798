// Pivot clamp of one elimination step.
module gmd_ldl_pivot
  import gmd_ldl_pkg::*;
(
    input  logic                    clk,
    input  logic signed [  S_W-1:0] pivot_raw,  // Re S_jj at the working scale
    input  logic        [LAM_W-1:0] lambda,
    input  logic                    pad,
    output logic        [  P_W-1:0] pivot,      // one cycle later
    output logic                    ill         // an unpadded pivot was clamped
);

  logic [P_W-1:0] floor_value;
  logic           below;

  assign floor_value = (pad || lambda == '0) ? P_W'(1) : lambda;
  assign below = pivot_raw < $signed({1'b0, floor_value});

  always_ff @(posedge clk) begin
    ill <= !pad && below;
    if (below) pivot <= floor_value;
    else pivot <= P_W'(pivot_raw);
  end

endmodule
