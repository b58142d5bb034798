// Reset of the synthesized small build from unknown register values.
module tb_reset_x;
  import gmd_pkg::*;

  localparam int unsigned NUM_RX = 4;
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS);
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 200;

  // PORTS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0]            pstrb = '0;
  logic [2:0]            pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [AXIS_W-1:0]     s_axis_chan_tdata = '0;
  logic                  s_axis_chan_tvalid = 1'b0;
  logic                  s_axis_chan_tready;
  logic                  s_axis_chan_tlast = 1'b0;
  logic [AXIS_W-1:0]     s_axis_vec_tdata = '0;
  logic                  s_axis_vec_tvalid = 1'b0;
  logic                  s_axis_vec_tready;
  logic                  s_axis_vec_tlast = 1'b0;
  logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata = '0;
  logic [LLR_LANES-1:0]  s_axis_prior_tkeep = '0;
  logic                  s_axis_prior_tvalid = 1'b0;
  logic                  s_axis_prior_tready;
  logic                  s_axis_prior_tlast = 1'b0;
  logic [LLR_BEAT_W-1:0] m_axis_llr_tdata;
  logic [LLR_LANES-1:0]  m_axis_llr_tkeep;
  logic [TUSER_W-1:0]    m_axis_llr_tuser;
  logic                  m_axis_llr_tvalid;
  logic                  m_axis_llr_tready = 1'b1;
  logic                  m_axis_llr_tlast;
  logic                  irq;

  // The netlist carries the small build's parameters already.
`ifdef GMD_RTL
  gmd_top #(.NUM_RX(NUM_RX), .NUM_STREAMS(NUM_STREAMS), .MAX_SUBCARRIERS(256)) dut (.*);
`else
  gmd_top dut (.*);
`endif

  // A period of 4 leaves room for a check between the edge that raises rst_n and the next one.
  always #2 clk = ~clk;

  // CHECKS
  int unsigned failures = 0;

  task automatic check_controls(input string phase, input int unsigned cycle);
    logic [5:0] held_low;
    held_low = {s_axis_chan_tready, s_axis_vec_tready, s_axis_prior_tready, pready, m_axis_llr_tvalid, irq};
    // tlast belongs to the beat, like tdata, tkeep and tuser, so it counts only with tvalid.
    if ($isunknown({held_low, pslverr}) || (m_axis_llr_tvalid && $isunknown(m_axis_llr_tlast))
        || (phase == "reset" && held_low != '0)) begin
      failures++;
      $error("%s cycle %0d: tready chan %b vec %b prior %b, pready %b, pslverr %b, tvalid %b, tlast %b, irq %b",
             phase, cycle, s_axis_chan_tready, s_axis_vec_tready, s_axis_prior_tready, pready, pslverr,
             m_axis_llr_tvalid, m_axis_llr_tlast, irq);
    end
  endtask

  initial begin
    @(posedge clk);
    for (int unsigned cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("reset", cycle);
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Cycles 1 to RESET_LATENCY after rst_n rises still hold every handshake low
    for (int unsigned cycle = 1; cycle <= RESET_LATENCY; cycle++) begin
      if (cycle > 1) @(negedge clk);
      #1;
      check_controls("reset", RESET_CYCLES + cycle);
    end
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("idle", cycle);
    end
    if (failures == 0) $display("reset from X: every control output known");
    $finish;
  end
endmodule
