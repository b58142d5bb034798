// Max-log demapper for half of the streams per cycle.
module gmd_demapper
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic          clk,
    input logic          rst_n,
          gmd_est_if.dst est,
          gmd_llr_if.src llr
);

  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned LATENCY = 11;

  typedef struct packed {
    logic     half;
    logic     ill;
    vec_tag_t tag;
  } side_t;

  logic  [     LATENCY-1:1]                              valid_q;
  side_t                                                 side_q      [LATENCY-1:1];

  logic  [STREAM_CNT_W-1:0]                              stream      [      LANES];
  logic  [             2:0]                              axis_bits   [      LANES];

  logic  [       LANES-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] llr_q;
  logic                                                  llr_valid_q;
  side_t                                                 llr_side_q;

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      llr_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[LATENCY-2:1], est.valid};
      llr_valid_q <= valid_q[LATENCY-1];
    end
  end

  // STREAM DECODE
  // A stream past the packet's count, with an unknown code or in an erasure gets zero axis
  // bits, which makes every one of its lanes zero.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      stream[l] = (STREAM_CNT_W)'(l) + (est.half ? STREAM_CNT_W'(LANES) : '0);
      if (stream[l] < est.tag.num_streams && !est.tag.erasure) begin
        axis_bits[l] = qam_axis_bits(est.tag.qam[stream[l][STREAM_IDX_W-1:0]]);
      end else begin
        axis_bits[l] = '0;
      end
    end
  end

  // SIDEBAND INPUT STAGE
  always_ff @(posedge clk) begin
    side_q[1].half <= est.half;
    side_q[1].ill  <= est.ill;
    side_q[1].tag  <= est.tag;
  end

  // SIDEBAND DELAY
  for (genvar stage = 2; stage < LATENCY; stage++) begin : g_side_delay
    always_ff @(posedge clk) side_q[stage] <= side_q[stage-1];
  end

  always_ff @(posedge clk) begin
    llr_side_q <= side_q[LATENCY-1];
  end

  // STREAMS
  for (genvar l = 0; l < LANES; l++) begin : g_stream
    gmd_demap_stream u_stream (
        .clk         (clk),
        .in_est_re   (est.est[l][EST_W-1:0]),
        .in_est_im   (est.est[l][2*EST_W-1:EST_W]),
        .in_sinr     (est.sinr[l]),
        .in_axis_bits(axis_bits[l]),
        .in_llr_scale(est.tag.llr_scale),
        .out_llr     (llr_q[l])
    );
  end

  assign llr.valid = llr_valid_q;
  assign llr.half  = llr_side_q.half;
  assign llr.ill   = llr_side_q.ill;
  assign llr.tag   = llr_side_q.tag;
  assign llr.llr   = llr_q;

endmodule
