// Interface timing and candidate packing of gmd_cand_gen, bound to every instance.
module gmd_cand_gen_chk
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned LATENCY = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input rot_t                 in_rot,
    input vec_tag_t             in_tag,
    input logic                 out_valid,
    input rot_t                 out_rot,
    input vec_tag_t             out_tag,
    input logic [MAX_CANDS-1:0] out_cand_valid
);

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);
  localparam int unsigned SOFT = LAYERS - 1;

  logic [COUNT_W-1:0] since_reset;
  int unsigned        count;
  logic [QAM_W-1:0]   code;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign count = $countones(out_cand_valid);
  assign code  = out_rot.layer_qam[SOFT];

  // INPUT
  in_soft_constellation :
  assert property (in_valid |-> in_rot.layer_qam[SOFT] inside {QAM_4, QAM_16, QAM_64});
  in_soft_gain_sign :
  assert property (in_valid |-> !in_rot.g[SOFT][COEF_W-1]);

  // FIXED LATENCY
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(in_valid, LATENCY)));
  out_rot_delay :
  assert property (out_valid |-> out_rot == $past(in_rot, LATENCY));
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));

  // CANDIDATE LIST
  out_cands_packed :
  assert property (out_valid |-> (out_cand_valid & (out_cand_valid + 1'b1)) == '0);
  out_count_qpsk :
  assert property (out_valid && code == QAM_4 |-> count == 4);
  out_count_16qam :
  assert property (out_valid && code == QAM_16 |-> count == 16);
  out_count_64qam :
  assert property (out_valid && code == QAM_64 |-> count inside {[16 : MAX_CANDS]});
  out_count_no_counter_hyp :
  assert property (out_valid && code == QAM_64 && !out_tag.counter_hyp |-> count == 16);

endmodule

bind gmd_cand_gen gmd_cand_gen_chk u_cand_gen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (rot.valid),
    .in_rot        (rot.rot),
    .in_tag        (rot.tag),
    .out_valid     (cand.valid),
    .out_rot       (cand.rot),
    .out_tag       (cand.tag),
    .out_cand_valid(cand.cand_valid)
);
