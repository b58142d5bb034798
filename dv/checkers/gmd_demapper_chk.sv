// Interface timing and lane invariants of gmd_demapper, bound to every instance.
module gmd_demapper_chk
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned LATENCY = 11,
    localparam int unsigned LANES = NUM_STREAMS / 2
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              in_valid,
    input logic                                              in_half,
    input logic                                              in_ill,
    input vec_tag_t                                          in_tag,
    input logic                                              out_valid,
    input logic                                              out_half,
    input logic                                              out_ill,
    input vec_tag_t                                          out_tag,
    input logic     [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] out_llr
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

  localparam logic [LLR_W-1:0] LLR_MIN_CODE = {1'b1, {(LLR_W - 1) {1'b0}}};

  // Lanes that may carry a nonzero LLR in this half
  function automatic logic [LANES-1:0][MAX_SYM_BITS-1:0] live_lanes(
      input logic half, input logic [MAX_STREAMS-1:0][QAM_W-1:0] qam,
      input logic [STREAM_CNT_W-1:0] num_streams, input logic erasure);
    logic [LANES-1:0][MAX_SYM_BITS-1:0] live;
    live = '0;
    for (int l = 0; l < LANES; l++) begin
      int stream;
      int bits;
      stream = l + (half ? LANES : 0);
      bits   = (stream < int'(num_streams) && !erasure) ? int'(qam_axis_bits(qam[stream])) : 0;
      for (int j = 0; j < MAX_SYM_BITS; j++) live[l][j] = (j < 2 * bits);
    end
    return live;
  endfunction

  function automatic logic any_outside(input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr,
                                       input logic [LANES-1:0][MAX_SYM_BITS-1:0] live);
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (!live[l][j] && llr[l][j] != '0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic any_min_code(input logic [LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr);
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (llr[l][j] == LLR_MIN_CODE) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  logic [COUNT_W-1:0] since_reset;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  // HALF ORDER
  in_half_one_follows :
  assert property (in_valid && !in_half |=> in_valid && in_half);
  in_half_zero_leads :
  assert property (in_valid && in_half |-> $past(in_valid && !in_half));
  out_half_one_follows :
  assert property (out_valid && !out_half |=> out_valid && out_half);
  out_half_zero_leads :
  assert property (out_valid && out_half |-> $past(out_valid && !out_half));

  // FIXED LATENCY
  // The pipeline is empty for LATENCY cycles after reset, whatever was presented before it.
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(in_valid, LATENCY)));
  out_half_delay :
  assert property (out_valid |-> out_half == $past(in_half, LATENCY));
  out_ill_delay :
  assert property (out_valid |-> out_ill == $past(in_ill, LATENCY));
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));

  // LANES
  silent_lanes_zero :
  assert property (out_valid |-> !any_outside(
      out_llr, live_lanes(out_half, out_tag.qam, out_tag.num_streams, out_tag.erasure)
  ));
  symmetric_saturation :
  assert property (out_valid |-> !any_min_code(out_llr));

endmodule

bind gmd_demapper gmd_demapper_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_demapper_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (est.valid),
    .in_half  (est.half),
    .in_ill   (est.ill),
    .in_tag   (est.tag),
    .out_valid(llr.valid),
    .out_half (llr.half),
    .out_ill  (llr.ill),
    .out_tag  (llr.tag),
    .out_llr  (llr.llr)
);
