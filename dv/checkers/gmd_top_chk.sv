// Port-level invariants of gmd_top, bound to the top.
module gmd_top_chk
  import gmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pready,
    input logic                  s_axis_chan_tready,
    input logic                  s_axis_vec_tvalid,
    input logic                  s_axis_vec_tready,
    input logic [LLR_BEAT_W-1:0] m_axis_llr_tdata,
    input logic [ LLR_LANES-1:0] m_axis_llr_tkeep,
    input logic [   TUSER_W-1:0] m_axis_llr_tuser,
    input logic                  m_axis_llr_tvalid,
    input logic                  m_axis_llr_tready,
    input logic                  m_axis_llr_tlast,
    input logic                  irq
);

  localparam int unsigned COUNT_W = 32;

  logic                    vec_take;
  logic                    llr_take;
  logic                    in_record;  // a record's first beat has been taken
  logic                    seen_record;
  llr_user_t               user;
  llr_user_t               prev_user;
  logic      [COUNT_W-1:0] vectors;
  logic      [COUNT_W-1:0] records;

  assign vec_take = s_axis_vec_tvalid && s_axis_vec_tready;
  assign llr_take = m_axis_llr_tvalid && m_axis_llr_tready;
  assign user = llr_user_t'(m_axis_llr_tuser);

  // RECORD TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
      seen_record <= 1'b0;
      prev_user <= '0;
      vectors <= '0;
      records <= '0;
    end else begin
      if (vec_take) vectors <= vectors + 1'b1;
      if (llr_take) begin
        in_record <= !m_axis_llr_tlast;
        if (m_axis_llr_tlast) begin
          records <= records + 1'b1;
          seen_record <= 1'b1;
          prev_user <= user;
        end
      end
    end
  end

  // RESET
  // The outputs must already be low at the first edge that samples rst_n low, because a
  // transfer taken at that edge would be taken by logic in reset.
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_chan_tready && !s_axis_vec_tready && !pready
                                             && !m_axis_llr_tvalid && !irq);

  // OUTPUT HANDSHAKE
  llr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
                   && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));

  // BEAT SHAPE
  keep_from_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid |-> m_axis_llr_tkeep[0]
                   && ((m_axis_llr_tkeep & (m_axis_llr_tkeep + 1'b1)) == '0));

  full_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !m_axis_llr_tlast |-> &m_axis_llr_tkeep && !in_record);

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_lane
    unused_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axis_llr_tvalid && !m_axis_llr_tkeep[lane]
                     |-> m_axis_llr_tdata[lane*LLR_W+:LLR_W] == '0);
  end

  second_beat_same_user :
  assert property (@(posedge clk) disable iff (!rst_n)
                   llr_take && !m_axis_llr_tlast |=> !m_axis_llr_tvalid
                   || $stable(
      m_axis_llr_tuser
  ));

  // RECORD ORDER
  // One record per vector, never ahead of its vector, and the records of a packet are
  // contiguous and step through subcarriers before symbols.
  no_record_before_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
                   llr_take && m_axis_llr_tlast |-> records < vectors);

  first_at_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && user.first |-> user.sym == '0 && user.sc == '0);

  first_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !seen_record |-> user.first);

  packet_starts_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !in_record && seen_record
                   |-> user.first == prev_user.last);

  packet_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !in_record && seen_record && !prev_user.last
                   |-> user.pkt_id == prev_user.pkt_id
                   && ((user.sym == prev_user.sym && user.sc == prev_user.sc + 1'b1)
                   || (user.sym == prev_user.sym + 1'b1 && user.sc == '0)));

endmodule

bind gmd_top gmd_top_chk u_top_chk (.*);
