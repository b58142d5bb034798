// Input spacing and fixed latency of gmd_inv_post, bound to every instance.
module gmd_inv_post_chk #(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned TAG_W       = 8,
    parameter int unsigned LATENCY     = gmd_ldl_pkg::POST_LATENCY,
    parameter int unsigned SPACING     = gmd_ldl_pkg::SPACING
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              in_valid,
    input logic [      TAG_W-1:0]                            in_tag,
    input logic                                              out_valid,
    input logic [NUM_STREAMS-1:0][    gmd_pkg::UFLOAT_W-1:0] out_bias,
    input logic [NUM_STREAMS-1:0][    gmd_pkg::UFLOAT_W-1:0] out_sinr,
    input logic [NUM_STREAMS-1:0][gmd_pkg::STREAM_IDX_W-1:0] out_order,
    input logic                                              out_ill,
    input logic [      TAG_W-1:0]                            out_tag
);

  // ARMING
  // Properties start only after an edge past the first has sampled rst_n low. At 0 ns the copy of
  // clk in one module can rise from its random start value while another's does not, so the first
  // edge sees start values that the rest of the block never clocked. Both initializers are needed.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;  // an edge came before this one
  logic reset_sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic armed;

  always_ff @(posedge clk) begin
    clocked <= 1'b1;
    if (clocked && !rst_n) reset_sampled <= 1'b1;
  end

  assign armed = rst_n && reset_sampled;

  // INPUT HISTORY
  logic [LATENCY-1:0]            valid_history;
  logic [LATENCY-1:0][TAG_W-1:0] tag_history;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_history <= '0;
    else valid_history <= {valid_history[LATENCY-2:0], in_valid};
    tag_history <= {tag_history[LATENCY-2:0], in_tag};
  end

  // PROPERTIES
  // The lanes take the streams of one input over several cycles, so a closer input would
  // overwrite results before they are read.
  input_spacing :
  assert property (@(posedge clk) disable iff (!armed) in_valid |=> !in_valid [* (SPACING - 1)]);

  result_matches_input :
  assert property (@(posedge clk) disable iff (!armed) out_valid == valid_history[LATENCY-1]);

  result_tag :
  assert property (@(posedge clk) disable iff (!armed)
      out_valid |-> out_tag == tag_history[LATENCY-1]);

  result_known :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> !$isunknown(
      {out_bias, out_sinr, out_order, out_ill, out_tag}
  ));

endmodule

bind gmd_inv_post gmd_inv_post_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .TAG_W      (TAG_W)
) u_inv_post_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_bias (out_bias),
    .out_sinr (out_sinr),
    .out_order(out_order),
    .out_ill  (out_ill),
    .out_tag  (out_tag)
);
