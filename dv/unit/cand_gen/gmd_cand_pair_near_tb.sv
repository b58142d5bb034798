// Flat-port harness around gmd_cand_pair_near for the unit test.
module gmd_cand_pair_near_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned IN_W = 28
) (
    input  logic                             clk,
    input  logic signed [     IN_W-1:0]      in_z_i,
    input  logic signed [     IN_W-1:0]      in_z_q,
    input  coef_t                            in_g,
    input  logic        [    QAM_W-1:0]      in_code,
    output logic        [PAIR_BASE-1:0]      out_valid,
    output point_t      [PAIR_BASE-1:0]      out_point,
    output logic        [          7:0][2:0] out_order_i,
    output logic        [          7:0][2:0] out_order_q,
    output logic        [          7:0]      out_used_i,
    output logic        [          7:0]      out_used_q
);

  gmd_cand_pair_near #(
      .IN_W(IN_W)
  ) u_near (
      .clk        (clk),
      .in_z_i     (in_z_i),
      .in_z_q     (in_z_q),
      .in_g       (in_g),
      .in_code    (in_code),
      .out_valid  (out_valid),
      .out_point  (out_point),
      .out_order_i(out_order_i),
      .out_order_q(out_order_q),
      .out_used_i (out_used_i),
      .out_used_q (out_used_q)
  );

endmodule
