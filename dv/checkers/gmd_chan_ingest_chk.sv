// Channel handshake and row emission rules of gmd_chan_ingest, bound to every instance.
module gmd_chan_ingest_chk
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned ROW_W = $clog2(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic     [AXIS_W-1:0] s_axis_chan_tdata,
    input logic                  s_axis_chan_tvalid,
    input logic                  s_axis_chan_tlast,
    input logic                  s_axis_chan_tready,
    input logic                  head_valid,
    input logic                  pkt_active,
    input logic                  start,
    input logic                  noise_ready,
    input logic                  row_valid,
    input logic     [ ROW_W-1:0] row_index,
    input logic                  row_last,
    input pre_tag_t              row_tag,
    input logic                  sc_issue,
    input logic     [       1:0] slot_busy,
    input logic     [       1:0] slot_ready
);

  logic first_row;
  logic [AXIS_W:0] beat;

  assign first_row = row_valid && row_index == '0;
  assign beat = {s_axis_chan_tdata, s_axis_chan_tlast};

  // CHANNEL HANDSHAKE
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_chan_tready);
  beat_is_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_chan_tvalid && s_axis_chan_tready |-> head_valid || pkt_active);
  // The upstream, not ingest, must hold a beat that is not taken.
  upstream_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_chan_tvalid && !s_axis_chan_tready |=> s_axis_chan_tvalid && $stable(
      beat
  ));
  start_after_noise :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> noise_ready);

  // ROW EMISSION
  rows_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !$past(row_valid && !row_last) |-> row_index == '0);
  rows_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_last |=> row_valid && row_index == $past(
      row_index
  ) + 1'b1 && row_tag == $past(
      row_tag
  ));
  last_on_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_last == (row_index == ROW_W'(NUM_RX - 1)));
  subcarrier_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) first_row |=> !first_row [* (SC_PERIOD - 1)]);
  issue_with_first_row :
  assert property (@(posedge clk) disable iff (!rst_n) sc_issue == first_row);

  // SLOTS
  ready_implies_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_ready & ~slot_busy) == '0);

endmodule

bind gmd_chan_ingest gmd_chan_ingest_chk #(
    .NUM_RX(NUM_RX),
    .NUM_STREAMS(NUM_STREAMS)
) u_chan_ingest_chk (.*);
