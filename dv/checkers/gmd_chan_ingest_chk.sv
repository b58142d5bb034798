// Channel handshake and row emission rules of gmd_chan_ingest, bound to every instance.
module gmd_chan_ingest_chk
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned ROW_W = $clog2(NUM_RX),
    localparam int unsigned SC_IDX_W = $clog2(MAX_SUBCARRIERS),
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
    input logic     [       1:0] slot_ready,

    // PACKET AND SLOT STATE
    input logic                    pkt_discard,
    input logic                    pkt_bank,
    input logic [STREAM_CNT_W-1:0] pkt_num_rx,
    input logic [    SC_CNT_W-1:0] pkt_num_sc,
    input logic [       ROW_W-1:0] row_count,
    input logic [    SC_IDX_W-1:0] sc_count,
    input logic                    noise_pending,
    input logic                    whiten_busy,
    input logic                    whiten_done,
    input logic                    rd_slot,
    input logic                    wr_slot,
    input logic [             1:0] slot_bank,
    input logic                    a_valid,
    input logic                    a_slot,
    input logic                    b_valid,
    input logic                    b_slot,
    input logic                    c1_valid,
    input logic                    c1_slot,
    input logic                    c2_valid,
    input logic                    c2_slot,
    input logic                    c3_valid,
    input logic                    c3_slot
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

  logic first_row;
  logic [AXIS_W:0] beat;

  assign first_row = row_valid && row_index == '0;
  assign beat = {s_axis_chan_tdata, s_axis_chan_tlast};

  // CHANNEL HANDSHAKE
  ready_low_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !s_axis_chan_tready);
  beat_is_claimed :
  assert property (@(posedge clk) disable iff (!armed)
      s_axis_chan_tvalid && s_axis_chan_tready |-> head_valid || pkt_active);
  // The upstream, not ingest, must hold a beat that is not taken.
  upstream_holds_beat :
  assert property (@(posedge clk) disable iff (!armed)
      s_axis_chan_tvalid && !s_axis_chan_tready |=> s_axis_chan_tvalid && $stable(
      beat
  ));
  start_after_noise :
  assert property (@(posedge clk) disable iff (!armed) start |-> noise_ready);

  // ROW EMISSION
  rows_start_at_zero :
  assert property (@(posedge clk) disable iff (!armed) row_valid && !$past(row_valid && !row_last) |-> row_index == '0);
  rows_consecutive :
  assert property (@(posedge clk) disable iff (!armed) row_valid && !row_last |=> row_valid && row_index == $past(
      row_index
  ) + 1'b1 && row_tag == $past(
      row_tag
  ));
  last_on_last_row :
  assert property (@(posedge clk) disable iff (!armed) row_valid |-> row_last == (row_index == ROW_W'(NUM_RX - 1)));
  subcarrier_spacing :
  assert property (@(posedge clk) disable iff (!armed) first_row |=> !first_row [* (SC_PERIOD - 1)]);
  issue_with_first_row :
  assert property (@(posedge clk) disable iff (!armed) sc_issue == first_row);

  // SLOTS
  ready_implies_busy :
  assert property (@(posedge clk) disable iff (!armed) (slot_ready & ~slot_busy) == '0);

  // The write slot follows the read slot by the finished slots, and the slot under fill holds
  // the packet's bank. The newer slot belongs to the packet in progress whenever the older does.
  logic filling;

  assign filling = pkt_active && !pkt_discard && row_count != '0;

  slots_in_order :
  assert property (@(posedge clk) disable iff (!armed) (slot_busy[rd_slot] || !slot_busy[!rd_slot]) &&
                   wr_slot == (rd_slot ^ (^slot_busy) ^ filling) &&
                   (!slot_busy[!rd_slot] || slot_bank[rd_slot] != pkt_bank || slot_bank[!rd_slot] == pkt_bank));
  slot_under_fill :
  assert property (@(posedge clk) disable iff (!armed)
      filling |-> slot_busy[wr_slot] && !slot_ready[wr_slot] && slot_bank[wr_slot] == pkt_bank);
  stages_in_busy_slots :
  assert property (@(posedge clk) disable iff (!armed) (!a_valid || slot_busy[a_slot]) &&
                   (!b_valid || slot_busy[b_slot]) &&
                   (!c1_valid || (slot_busy[c1_slot] && !slot_ready[c1_slot])) &&
                   (!c2_valid || (slot_busy[c2_slot] && !slot_ready[c2_slot])) &&
                   (!c3_valid || (slot_busy[c3_slot] && !slot_ready[c3_slot])));

  // PACKET STATE
  counts_in_range :
  assert property (@(posedge clk) disable iff (!armed) pkt_active ? (STREAM_CNT_W'(row_count) < pkt_num_rx &&
                   pkt_num_rx <= STREAM_CNT_W'(NUM_RX) && SC_CNT_W'(sc_count) < pkt_num_sc &&
                   pkt_num_sc <= SC_CNT_W'(MAX_SUBCARRIERS)) : row_count == '0);
  no_noise_during_packet :
  assert property (@(posedge clk) disable iff (!armed)
      pkt_active |-> !noise_pending && !noise_ready && !whiten_busy && !whiten_done);
  noise_before_start :
  assert property (@(posedge clk) disable iff (!armed) (!noise_ready || noise_pending) &&
                   (!(whiten_busy || whiten_done) || (noise_pending && !noise_ready)));

endmodule

bind gmd_chan_ingest gmd_chan_ingest_chk #(
    .NUM_RX(NUM_RX),
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
) u_chan_ingest_chk (
    .*,
    .whiten_busy(u_whiten.busy),
    .slot_bank  ({slot_meta[1].bank, slot_meta[0].bank})
);
