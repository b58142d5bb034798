// Interface timing and value ranges of gmd_soft_sym, bound to every instance.
module gmd_soft_sym_chk
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned LATENCY = SOFT_LATENCY
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       in_valid,
    input logic                                       in_half,
    input vec_tag_t                                   in_tag,
    input prior_rec_t                                 in_prior,
    input logic                                       out_valid,
    input logic       [NUM_STREAMS-1:0][2*XBAR_W-1:0] out_xbar,
    input logic       [NUM_STREAMS-1:0][   VAR_W-1:0] out_variance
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

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);
  localparam logic [VAR_W-1:0] VAR_ONE = VAR_W'(1) << VAR_FRAC;
  localparam logic [VAR_W-1:0] VAR_LIMIT = VAR_W'(3) << VAR_FRAC;  // 3 (M - 1) / (M + 1) < 3
  localparam int signed XBAR_LIMIT = 19449;  // 31 k_mod of 1024-QAM, rounded up

  logic [    COUNT_W-1:0]                  since_reset;
  logic [NUM_STREAMS-1:0]                  in_silent;
  logic [NUM_STREAMS-1:0]                  in_zero;
  logic [    LATENCY-1:0][NUM_STREAMS-1:0] silent_q;
  logic [    LATENCY-1:0][NUM_STREAMS-1:0] zero_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!armed);

  // HALF ORDER AND SPACING
  in_half_one_follows :
  assert property (in_valid && !in_half |=> in_valid && in_half);
  out_vectors_apart :
  assert property (out_valid |=> !out_valid);

  // FIXED LATENCY
  // The pipeline is empty for LATENCY cycles after reset, whatever was presented before it.
  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != COUNT_W'(LATENCY)) since_reset <= since_reset + 1'b1;
  end

  out_valid_delay :
  assert property (out_valid == (since_reset == COUNT_W'(LATENCY) && $past(
      in_valid && !in_half, LATENCY
  )));

  // SILENT STREAMS AND ZERO PRIORS
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      automatic logic [2:0] code = qam_axis_bits(in_tag.qam[s]);
      in_silent[s] = s >= int'(in_tag.num_streams) || code == 3'd0;
      in_zero[s]   = 1'b1;
      for (int j = 0; j < MAX_SYM_BITS; j++) begin
        if (j < 2 * int'(code) && in_prior[s][j] != '0) in_zero[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    silent_q <= {silent_q[LATENCY-2:0], in_silent};
    zero_q   <= {zero_q[LATENCY-2:0], in_zero};
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic signed [XBAR_W-1:0] out_re;
    logic signed [XBAR_W-1:0] out_im;

    assign out_re = out_xbar[s][XBAR_W-1:0];
    assign out_im = out_xbar[s][2*XBAR_W-1:XBAR_W];

    silent_stream_unit :
    assert property (out_valid && silent_q[LATENCY-1][s] |->
                     out_xbar[s] == '0 && out_variance[s] == VAR_ONE);
    zero_priors_unit :
    assert property (out_valid && zero_q[LATENCY-1][s] |->
                     out_xbar[s] == '0 && out_variance[s] == VAR_ONE);
    variance_in_range :
    assert property (out_valid |-> out_variance[s] < VAR_LIMIT);
    mean_in_range :
    assert property (out_valid |-> out_re <= XBAR_LIMIT && out_re >= -XBAR_LIMIT
                                   && out_im <= XBAR_LIMIT && out_im >= -XBAR_LIMIT);
  end

  // COVER POINTS
  soft_back_to_back :
  cover property (@(posedge clk) disable iff (!armed) out_valid ##2 out_valid);

  soft_silent_stream :
  cover property (@(posedge clk) disable iff (!armed) out_valid && |silent_q[LATENCY-1]);

  soft_zero_priors :
  cover property (@(posedge clk) disable iff (!armed)
                  out_valid && |(zero_q[LATENCY-1] & ~silent_q[LATENCY-1]));

  soft_vector_after_reset :
  cover property (@(posedge clk) disable iff (!armed) in_valid && !in_half && $past(!rst_n));

endmodule

bind gmd_soft_sym gmd_soft_sym_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_soft_sym_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (det.valid),
    .in_half     (det.half),
    .in_tag      (det.tag),
    .in_prior    (det.prior),
    .out_valid   (symbols.valid),
    .out_xbar    (symbols.xbar),
    .out_variance(symbols.variance)
);
