// Interface timing and zero-gain SINRs of gmd_linear_det, bound to every instance.
module gmd_linear_det_chk
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned LATENCY = LIN_LATENCY,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned LANES = NUM_STREAMS / 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_half,
    input logic                  soft_valid,
    input vec_tag_t              in_tag,
    input logic     [WORD_W-1:0] in_state,
    input logic                  out_valid,
    input logic                  out_half,
    input logic                  out_ill,
    input vec_tag_t              out_tag,
    input ufloat_t  [ LANES-1:0] out_sinr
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

  localparam int unsigned BLOCK_W = mmse_block_w(NUM_RX);
  localparam int unsigned G_ROW_W = 2 * G_MANT_W * NUM_RX;

  function automatic logic [LANES-1:0] zero_rows(input logic [WORD_W-1:0] state);
    logic [LANES-1:0] zero;
    for (int l = 0; l < LANES; l++) zero[l] = (state[l*BLOCK_W+:G_ROW_W] == '0);
    return zero;
  endfunction

  function automatic logic any_nonzero_sinr(input ufloat_t [LANES-1:0] sinr,
                                            input logic [LANES-1:0] lanes);
    for (int l = 0; l < LANES; l++) begin
      if (lanes[l] && sinr[l] != '0) return 1'b1;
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
  out_tag_delay :
  assert property (out_valid |-> out_tag == $past(in_tag, LATENCY));

  // SOFT SYMBOLS
  // Half 0 takes the soft symbols from the port and half 1 from the copy held one cycle, so they
  // must arrive exactly SOFT_LATENCY cycles after half 0.
  soft_valid_delay :
  assert property (since_reset >= COUNT_W'(SOFT_LATENCY) |-> soft_valid == $past(
      in_valid && !in_half, SOFT_LATENCY
  ));

  // ILL ON BOTH HALVES
  out_ill_whole_vector :
  assert property (out_valid && out_half |-> out_ill == $past(out_ill));

  // STREAMS WITHOUT GAIN
  zero_row_sinr_zero :
  assert property (out_valid |-> !any_nonzero_sinr(out_sinr, $past(zero_rows(in_state), LATENCY)));

endmodule

bind gmd_linear_det gmd_linear_det_chk #(
    .NUM_RX     (NUM_RX),
    .NUM_STREAMS(NUM_STREAMS)
) u_linear_det_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (det.valid),
    .in_half   (det.half),
    .soft_valid(symbols.valid),
    .in_tag    (det.tag),
    .in_state  (det.state),
    .out_valid (est.valid),
    .out_half  (est.half),
    .out_ill   (est.ill),
    .out_tag   (est.tag),
    .out_sinr  (est.sinr)
);
