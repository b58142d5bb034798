// Bank proof harness: job control, ingest and state memory at 2 RX and 2 streams.
module gmd_formal_banks
  import gmd_pkg::*;
  import gmd_formal_pkg::*;
#(
    parameter int unsigned NUM_RX = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_SUBCARRIERS = 2,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    // STREAMS
    input logic [AXIS_W-1:0] s_axis_chan_tdata,
    input logic              s_axis_chan_tvalid,
    input logic              s_axis_chan_tlast,

    // SEQUENCER STAND-IN
    input logic seq_take,
    input logic seq_done,
    input logic seq_release,
    input logic seq_release_bank,
    input logic seq_read,
    input logic seq_read_bank,
    input logic seq_abort_hit,
    input logic seq_abort_miss,
    input logic seq_frame_err,
    input logic seq_record,
    input logic seq_record_last,

    // STAND-IN CHOICES
    input logic pre_go,
    input logic pre_ill
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);

  // UNIT INTERFACES
  gmd_pre_ctrl_if pre_ctrl ();
  gmd_bank_if bank ();
  gmd_det_ctrl_if det_ctrl ();
  gmd_cmpl_if cmpl ();
  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) state_rd ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  chan_tready;
  logic                  pre_overflow;

  // DESIGN UNDER PROOF
  gmd_job_ctrl #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_job_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .pre_ctrl(pre_ctrl),
      .bank(bank),
      .det_ctrl(det_ctrl),
      .cmpl(cmpl)
  );

  gmd_chan_ingest #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_chan_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_chan_tdata(s_axis_chan_tdata),
      .s_axis_chan_tvalid(s_axis_chan_tvalid),
      .s_axis_chan_tready(chan_tready),
      .s_axis_chan_tlast(s_axis_chan_tlast),
      .ctrl(pre_ctrl),
      .rows(rows)
  );

  gmd_state_mem #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_state_mem (
      .clk(clk),
      .rst_n(rst_n),
      .wr(state_wr),
      .bank(bank),
      .rd(state_rd)
  );

  // SEQUENCER CUT
  // The sequencer proof shows that it starts a packet only when job control offers a ready
  // head and it is idle, and that it reads and releases a bank only between the take of a
  // packet in that bank and the release. These are the stand-in's rules here, and packets
  // complete in order once their last vector is taken.
  logic             seq_active;
  logic [BANKS-1:0] drain_open;
  logic [      3:0] unretired;  // packets with every vector taken, completion not yet written

  assign det_ctrl.head_take = seq_take;
  assign det_ctrl.vec_done = seq_done;
  assign det_ctrl.bank_release = seq_release;
  assign det_ctrl.release_bank = seq_release_bank;
  assign det_ctrl.abort_hit = seq_abort_hit;
  assign det_ctrl.abort_miss = seq_abort_miss;
  assign det_ctrl.frame_err = seq_frame_err;
  assign det_ctrl.frame_err_id = '0;
  assign state_rd.req = seq_read;
  assign state_rd.bank = seq_read_bank;
  assign state_rd.sc = '0;
  assign state_rd.word = 1'b0;
  assign cmpl.rec = seq_record;
  assign cmpl.rec_id = '0;
  assign cmpl.rec_erasure = 1'b0;
  assign cmpl.rec_last = seq_record_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active <= 1'b0;
      drain_open <= '0;
      unretired  <= '0;
    end else begin
      unretired <= unretired + 4'(seq_done) - 4'(seq_record && seq_record_last);
      if (seq_take) seq_active <= 1'b1;
      else if (seq_done) seq_active <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (seq_release && seq_release_bank == 1'(b)) drain_open[b] <= 1'b0;
        if (seq_take && !det_ctrl.head_drain && det_ctrl.head_bank == 1'(b)) drain_open[b] <= 1'b1;
      end
    end
  end

  // CUT ARITHMETIC
  gmd_formal_pre u_pre (
      .clk(clk),
      .rst_n(rst_n),
      .go(pre_go),
      .ill(pre_ill),
      .overflow(pre_overflow),
      .rows(rows),
      .state_wr(state_wr)
  );

  // ASSUMPTIONS
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
    assume (!seq_take || (det_ctrl.head_valid && det_ctrl.head_ready && !seq_active));
    assume (!seq_done || (seq_active && !seq_take));
    assume (!seq_release || drain_open[seq_release_bank]);
    assume (!seq_read || drain_open[seq_read_bank]);
    assume (!(seq_record && seq_record_last) || unretired != '0);
  end

  // DESCRIPTORS
  // The record proof assumes this of the order's head.
  head_desc_legal :
  assert property (@(posedge clk) !rst_n || !det_ctrl.head_take ||
                   desc_legal(det_ctrl.head_desc, NUM_RX, NUM_STREAMS, MAX_SUBCARRIERS));

  // BANK OWNERSHIP
  // The sequencer proof assumes that a ready head never names a bank still draining.
  ready_head_not_draining :
  assert property (@(posedge clk) !rst_n || !(det_ctrl.head_valid && det_ctrl.head_ready &&
                   !det_ctrl.head_drain && drain_open[det_ctrl.head_bank]));

  drain_window_is_draining :
  assert property (@(posedge clk) !rst_n || ((!drain_open[0] || bank.state[0] == BANK_DRAINING) &&
                   (!drain_open[1] || bank.state[1] == BANK_DRAINING)));

  // The stand-in holds as many subcarriers as preprocessing can have in flight.
  pre_slots_suffice :
  assert property (@(posedge clk) !rst_n || !pre_overflow);

  write_only_filling :
  assert property (@(posedge clk) !rst_n || !state_wr.valid || bank.squash[state_wr.bank] ||
                   bank.state[state_wr.bank] == BANK_FILLING);

  read_only_draining :
  assert property (@(posedge clk) !rst_n || !state_rd.req ||
                   bank.state[state_rd.bank] == BANK_DRAINING);

  // REACHED EVENTS
  logic [BANKS-1:0] bank_drsd;  // mode of the packet that filled the bank
  logic [BANKS-1:0] seen_release;
  logic             seen_mmse;
  logic             seen_drsd;
  logic             seen_abort_pre;

  always_ff @(posedge clk) begin
    if (pre_ctrl.start) bank_drsd[pre_ctrl.start_bank] <= pre_ctrl.head_desc.mode == MODE_DRSD;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_release <= '0;
      seen_mmse <= 1'b0;
      seen_drsd <= 1'b0;
      seen_abort_pre <= 1'b0;
    end else begin
      if (seq_release) begin
        seen_release[seq_release_bank] <= 1'b1;
        if (bank_drsd[seq_release_bank]) seen_drsd <= 1'b1;
        else seen_mmse <= 1'b1;
      end
      if (pre_ctrl.abort) seen_abort_pre <= 1'b1;
    end
  end

  // One packet of each mode filled and drained, in both banks, and an ABORT.PRE.
  both_modes_both_banks_and_abort :
  cover property (@(posedge clk) rst_n && seen_mmse && seen_drsd && (&seen_release) &&
                  seen_abort_pre);

endmodule
