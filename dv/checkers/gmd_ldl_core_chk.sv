// Request spacing and fixed response latency of gmd_ldl_core, bound to every instance.
module gmd_ldl_core_chk
  import gmd_pkg::*;
#(
    parameter int unsigned TAG_W   = 8,
    parameter int unsigned LATENCY = gmd_ldl_pkg::CORE_LATENCY,
    parameter int unsigned SPACING = gmd_ldl_pkg::SPACING
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          req_valid,
    input logic        [    TAG_W-1:0]                   req_tag,
    input logic                                          rsp_valid,
    input logic        [          9:0][2*INV_MANT_W-1:0] rsp_inv,
    input logic signed [INV_EXP_W-1:0]                   rsp_exp,
    input logic                                          rsp_ill,
    input logic        [    TAG_W-1:0]                   rsp_tag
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

  // REQUEST HISTORY
  logic [LATENCY-1:0]            valid_history;
  logic [LATENCY-1:0][TAG_W-1:0] tag_history;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_history <= '0;
    else valid_history <= {valid_history[LATENCY-2:0], req_valid};
    tag_history <= {tag_history[LATENCY-2:0], req_tag};
  end

  // RESPONSE NORMALIZATION
  localparam int unsigned NORM_BITS = 22;
  localparam logic signed [INV_MANT_W-1:0] LIMIT = INV_MANT_W'(1 << NORM_BITS);

  logic [INV_MANT_W-1:0] magnitude_or;
  logic                  within_range;

  always_comb begin
    magnitude_or = '0;
    within_range = 1'b1;
    for (int e = 0; e < 10; e++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [INV_MANT_W-1:0] value;
        value = rsp_inv[e][c*INV_MANT_W+:INV_MANT_W];
        magnitude_or |= value[INV_MANT_W-1] ? ~value : value;
        if (value > LIMIT || value < -LIMIT) within_range = 1'b0;
      end
    end
  end

  // PROPERTIES
  // The core shares its multipliers between the cycles of one request, so a closer request
  // would corrupt the one before it.
  request_spacing :
  assert property (@(posedge clk) disable iff (!armed) req_valid |=> !req_valid [* (SPACING - 1)]);

  response_follows_request :
  assert property (@(posedge clk) disable iff (!armed) req_valid |-> ##LATENCY rsp_valid);

  response_matches_request :
  assert property (@(posedge clk) disable iff (!armed) rsp_valid == valid_history[LATENCY-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!armed)
      rsp_valid |-> rsp_tag == tag_history[LATENCY-1]);

  response_normalized :
  assert property (@(posedge clk) disable iff (!armed)
      rsp_valid |-> within_range && magnitude_or >= INV_MANT_W'((1 << (NORM_BITS - 1)) - 1));

  response_known :
  assert property (@(posedge clk) disable iff (!armed) rsp_valid |-> !$isunknown(
      {rsp_inv, rsp_exp, rsp_ill, rsp_tag}
  ));

endmodule

bind gmd_ldl_core gmd_ldl_core_chk #(
    .TAG_W(ldl.TAG_W)
) u_ldl_core_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(ldl.req_valid),
    .req_tag  (ldl.req_tag),
    .rsp_valid(ldl.rsp_valid),
    .rsp_inv  (ldl.rsp_inv),
    .rsp_exp  (ldl.rsp_exp),
    .rsp_ill  (ldl.rsp_ill),
    .rsp_tag  (ldl.rsp_tag)
);
