// One Newton-Raphson step y (2 - x y) for the reciprocal.
module gmd_recip_iter #(
    parameter int unsigned X_W   = 30,
    parameter int unsigned Y_W   = 10,
    parameter int unsigned ERR_W = 20,
    parameter int unsigned OUT_W = 20
) (
    input  logic             clk,
    input  logic [  X_W-1:0] x,
    input  logic [  Y_W-1:0] y,
    output logic [OUT_W-1:0] y_out  // six cycles after x and y
);

  localparam int unsigned XY_W = X_W + Y_W;
  localparam int unsigned E_SHIFT = X_W + Y_W - 1 - ERR_W;
  localparam int unsigned F_W = ERR_W + 2;
  localparam int unsigned YF_W = Y_W + F_W;
  localparam int unsigned Y_SHIFT = ERR_W + Y_W - OUT_W;

  // ERROR TERM
  // The top two product bits are always zero because both operands are unsigned.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [XY_W+1:0] xy;
  logic signed [YF_W+1:0] yf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ Y_W-1:0] y_err;

  gmd_ldl_mul #(
      .A_W    (X_W + 1),
      .B_W    (Y_W + 1),
      .SPLIT_A(1'b1)
  ) u_mul_xy (
      .clk    (clk),
      .a      ($signed({1'b0, x})),
      .b      ($signed({1'b0, y})),
      .product(xy)
  );

  gmd_ldl_delay #(
      .W    (Y_W),
      .DEPTH(3)
  ) u_y_delay (
      .clk     (clk),
      .in_data (y),
      .out_data(y_err)
  );

  logic [XY_W-1:0] xy_rounded;
  logic [ F_W-1:0] f;

  assign xy_rounded = XY_W'(xy) + (XY_W'(1) << (E_SHIFT - 1));

  always_ff @(posedge clk) begin
    f <= (F_W'(1) << (ERR_W + 1)) - F_W'(xy_rounded >> E_SHIFT);
  end

  // CORRECTION

  gmd_ldl_mul #(
      .A_W    (Y_W + 1),
      .B_W    (F_W + 1),
      .SPLIT_A(1'b1)
  ) u_mul_yf (
      .clk    (clk),
      .a      ($signed({1'b0, y_err})),
      .b      ($signed({1'b0, f})),
      .product(yf)
  );

  logic [YF_W-1:0] yf_rounded;
  logic [YF_W-1:0] y_next;

  assign yf_rounded = YF_W'(yf) + (YF_W'(1) << (Y_SHIFT - 1));
  assign y_next = yf_rounded >> Y_SHIFT;

  always_ff @(posedge clk) begin
    y_out <= (y_next > YF_W'({OUT_W{1'b1}})) ? {OUT_W{1'b1}} : OUT_W'(y_next);
  end

endmodule
