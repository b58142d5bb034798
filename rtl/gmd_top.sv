// Garganey-MIMO soft-output MIMO detector.
module gmd_top
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS)
) (
    input  logic                    clk,
    input  logic                    rst_n,

    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [APB_ADDR_W-1:0]   paddr,
    input  logic [APB_DATA_W-1:0]   pwdata,
    input  logic [3:0]              pstrb,
    input  logic [2:0]              pprot,
    output logic [APB_DATA_W-1:0]   prdata,
    output logic                    pready,
    output logic                    pslverr,

    // CHANNEL STREAM
    input  logic [AXIS_W-1:0]       s_axis_chan_tdata,
    input  logic                    s_axis_chan_tvalid,
    output logic                    s_axis_chan_tready,
    input  logic                    s_axis_chan_tlast,

    // VECTOR STREAM
    input  logic [AXIS_W-1:0]       s_axis_vec_tdata,
    input  logic                    s_axis_vec_tvalid,
    output logic                    s_axis_vec_tready,
    input  logic                    s_axis_vec_tlast,

    // PRIOR STREAM
    input  logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input  logic [LLR_LANES-1:0]    s_axis_prior_tkeep,
    input  logic                    s_axis_prior_tvalid,
    output logic                    s_axis_prior_tready,
    input  logic                    s_axis_prior_tlast,

    // LLR STREAM
    output logic [LLR_BEAT_W-1:0]   m_axis_llr_tdata,
    output logic [LLR_LANES-1:0]    m_axis_llr_tkeep,
    output logic [TUSER_W-1:0]      m_axis_llr_tuser,
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic                    m_axis_llr_tlast,

    output logic                    irq
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned LANES = NUM_STREAMS / 2;
  localparam int unsigned OUT_BEATS = 128;  // output buffer depth, also the sequencer's credits

  // UNIT INTERFACES
  gmd_pre_ctrl_if pre_ctrl ();
  gmd_bank_if bank ();
  gmd_det_ctrl_if det_ctrl ();
  gmd_cmpl_if cmpl ();
  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();
  gmd_gram_if #(.NUM_STREAMS(NUM_STREAMS)) gram ();
  gmd_order_if drsd_order ();
  gmd_chol_if drsd_chol ();
  gmd_state_wr_if #(.WORD_W(WORD_W)) state_wr ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) state_rd ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det ();
  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) drsd_det ();
  gmd_rot_if drsd_rot ();
  gmd_cand_if drsd_cand ();
  gmd_metric_if drsd_metric ();
  gmd_est_if #(.LANES(LANES)) estimates ();
  gmd_llr_if #(.LANES(LANES)) demap_llr ();
  gmd_llr_if #(.LANES(LANES)) drsd_llr ();
  gmd_llr_if #(.LANES(LANES)) erase_llr ();
  gmd_credit_if credit ();

  logic chan_tready;
  logic vec_tready;
  logic prior_tready;
  logic llr_tvalid;
  logic ctrl_pready;
  logic ctrl_irq;
  logic ports_live;  // handshakes allowed, see RESET GATING
  logic chan_tvalid;
  logic vec_tvalid;
  logic prior_tvalid;
  logic llr_tready;

  // JOB CONTROL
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
      .pready(ctrl_pready),
      .pslverr(pslverr),
      .irq(ctrl_irq),
      .pre_ctrl(pre_ctrl),
      .bank(bank),
      .det_ctrl(det_ctrl),
      .cmpl(cmpl)
  );

  // PREPROCESSING
  gmd_chan_ingest #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_chan_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_chan_tdata(s_axis_chan_tdata),
      .s_axis_chan_tvalid(chan_tvalid),
      .s_axis_chan_tready(chan_tready),
      .s_axis_chan_tlast(s_axis_chan_tlast),
      .ctrl(pre_ctrl),
      .rows(rows)
  );

  gmd_gram_array #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gram_array (
      .clk(clk),
      .rst_n(rst_n),
      .rows(rows),
      .gram(gram)
  );

  gmd_inverter #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_inverter (
      .clk(clk),
      .rst_n(rst_n),
      .rows(rows),
      .gram(gram),
      .order(drsd_order),
      .chol(drsd_chol),
      .state_wr(state_wr)
  );

  // The permuted Cholesky unit reads the same Gram interface as the inverter.
  gmd_perm_chol u_perm_chol (
      .clk(clk),
      .rst_n(rst_n),
      .gram(gram),
      .order(drsd_order),
      .chol(drsd_chol)
  );

  // CHANNEL-STATE MEMORY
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

  // DETECTION
  gmd_det_seq #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS),
      .CREDITS(OUT_BEATS)
  ) u_det_seq (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_vec_tdata(s_axis_vec_tdata),
      .s_axis_vec_tvalid(vec_tvalid),
      .s_axis_vec_tready(vec_tready),
      .s_axis_vec_tlast(s_axis_vec_tlast),
      .s_axis_prior_tdata(s_axis_prior_tdata),
      .s_axis_prior_tvalid(prior_tvalid),
      .s_axis_prior_tready(prior_tready),
      .s_axis_prior_tlast(s_axis_prior_tlast),
      .ctrl(det_ctrl),
      .rd(state_rd),
      .det(det),
      .drsd_det(drsd_det),
      .erase(erase_llr),
      .credit(credit)
  );

  gmd_linear_det #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_linear_det (
      .clk(clk),
      .rst_n(rst_n),
      .det(det),
      .est(estimates)
  );

  gmd_demapper #(.NUM_STREAMS(NUM_STREAMS)) u_demapper (
      .clk(clk),
      .rst_n(rst_n),
      .est(estimates),
      .llr(demap_llr)
  );

  // DRSD DETECTION
  gmd_drsd_front #(.NUM_RX(NUM_RX)) u_drsd_front (
      .clk(clk),
      .rst_n(rst_n),
      .det(drsd_det),
      .rot(drsd_rot)
  );

  gmd_cand_gen u_cand_gen (
      .clk(clk),
      .rst_n(rst_n),
      .rot(drsd_rot),
      .cand(drsd_cand)
  );

  gmd_sic_array u_sic_array (
      .clk(clk),
      .rst_n(rst_n),
      .cand(drsd_cand),
      .metric(drsd_metric)
  );

  gmd_min_tracker #(.NUM_STREAMS(NUM_STREAMS)) u_min_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .metric(drsd_metric),
      .llr(drsd_llr)
  );

  gmd_llr_assembler #(
      .NUM_STREAMS(NUM_STREAMS),
      .DEPTH(OUT_BEATS)
  ) u_llr_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .demap(demap_llr),
      .drsd(drsd_llr),
      .erase(erase_llr),
      .credit(credit),
      .cmpl(cmpl),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tkeep(m_axis_llr_tkeep),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tlast(m_axis_llr_tlast)
  );

  // The prior lanes past a record's LLR count are ignored, and so is their keep.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_prior_tkeep;
  assign unused_prior_tkeep = ^s_axis_prior_tkeep;
  // verilator lint_on UNUSEDSIGNAL

  // RESET GATING
  // The handshake outputs follow rst_n directly, so nothing is offered or accepted in the first
  // reset cycle. They stay low for RESET_LATENCY cycles after rst_n rises, because the inverter
  // registers its reset and leaves reset that much later than the other units. The handshake
  // inputs are masked in the same cycles, so a unit never takes a beat that its port refused.
  logic [RESET_LATENCY:0] reset_done;

  assign reset_done[0] = 1'b1;

  for (genvar i = 0; i < RESET_LATENCY; i++) begin : g_reset_done
    always_ff @(posedge clk) begin
      if (!rst_n) reset_done[i+1] <= 1'b0;
      else reset_done[i+1] <= reset_done[i];
    end
  end

  assign ports_live          = rst_n && reset_done[RESET_LATENCY];
  assign s_axis_chan_tready  = chan_tready && ports_live;
  assign s_axis_vec_tready   = vec_tready && ports_live;
  assign s_axis_prior_tready = prior_tready && ports_live;
  assign m_axis_llr_tvalid   = llr_tvalid && ports_live;
  assign pready              = ctrl_pready && ports_live;
  assign irq                 = ctrl_irq && ports_live;
  assign chan_tvalid         = s_axis_chan_tvalid && ports_live;
  assign vec_tvalid          = s_axis_vec_tvalid && ports_live;
  assign prior_tvalid        = s_axis_prior_tvalid && ports_live;
  assign llr_tready          = m_axis_llr_tready && ports_live;

endmodule
