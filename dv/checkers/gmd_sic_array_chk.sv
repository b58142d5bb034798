// Rotation order, fixed latency and candidate pass-through of gmd_sic_array.
module gmd_sic_array_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned LATENCY = 17
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic     [          1:0] in_rot,
    input logic                     in_last_rot,
    input logic     [    QAM_W-1:0] in_qam,
    input ufloat_t                  in_lambda_inv,
    input logic                     in_ill,
    input vec_tag_t                 in_tag,
    input slot_prior_t              in_prior,
    input logic     [MAX_CANDS-1:0] in_cand_valid,
    input point_t   [MAX_CANDS-1:0] in_cand,
    input logic                     out_valid,
    input logic     [          1:0] out_rot,
    input logic                     out_last_rot,
    input logic     [    QAM_W-1:0] out_qam,
    input ufloat_t                  out_lambda_inv,
    input logic                     out_ill,
    input vec_tag_t                 out_tag,
    input slot_prior_t              out_prior,
    input logic     [MAX_CANDS-1:0] out_cand_valid,
    input point_t   [MAX_CANDS-1:0] out_cand
);

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  logic [COUNT_W-1:0] since_reset;
  logic [        1:0] next_rot;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_rot <= '0;
    else if (in_valid) next_rot <= in_last_rot ? 2'd0 : in_rot + 2'd1;
  end

  // INPUT
  rotations_in_order :
  assert property (in_valid |-> in_rot == next_rot);
  fourth_rotation_is_last :
  assert property (in_valid && in_rot == 2'd3 |-> in_last_rot);
  candidates_packed :
  assert property (in_valid |-> in_cand_valid != '0 && (in_cand_valid & (in_cand_valid + 1'b1)) == '0);

  // FIXED LATENCY
  // A rotation is taken in every cycle, and each one leaves exactly LATENCY cycles later.
  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(in_valid, LATENCY)));
  out_rot_delay :
  assert property (out_valid |-> out_rot == $past(
      in_rot, LATENCY
  ) && out_last_rot == $past(
      in_last_rot, LATENCY
  ));
  out_state_delay :
  assert property (out_valid |-> out_qam == $past(
      in_qam, LATENCY
  ) && out_lambda_inv == $past(
      in_lambda_inv, LATENCY
  ) && out_ill == $past(
      in_ill, LATENCY
  ));
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));
  out_prior_delay :
  assert property (out_valid |-> out_prior == $past(in_prior, LATENCY));

  // CANDIDATES
  candidates_pass :
  assert property (out_valid |-> out_cand_valid == $past(
      in_cand_valid, LATENCY
  ) && out_cand == $past(
      in_cand, LATENCY
  ));

endmodule

bind gmd_sic_array gmd_sic_array_chk #(
    .LATENCY(gmd_sic_pkg::SIC_LATENCY)
) u_sic_array_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (cand.valid),
    .in_rot        (cand.rot.rot),
    .in_last_rot   (cand.rot.last_rot),
    .in_qam        (cand.rot.layer_qam[gmd_drsd_pkg::LAYERS-1]),
    .in_lambda_inv (cand.rot.lambda_inv),
    .in_ill        (cand.rot.ill),
    .in_tag        (cand.tag),
    .in_prior      (cand.rot.prior[gmd_drsd_pkg::LAYERS-1]),
    .in_cand_valid (cand.cand_valid),
    .in_cand       (cand.cand),
    .out_valid     (metric.valid),
    .out_rot       (metric.rot),
    .out_last_rot  (metric.last_rot),
    .out_qam       (metric.qam),
    .out_lambda_inv(metric.lambda_inv),
    .out_ill       (metric.ill),
    .out_tag       (metric.tag),
    .out_prior     (metric.prior),
    .out_cand_valid(metric.cand_valid),
    .out_cand      (metric.cand)
);
