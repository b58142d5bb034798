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

    // LLR STREAM
    output logic [LLR_BEAT_W-1:0]   m_axis_llr_tdata,
    output logic [LLR_LANES-1:0]    m_axis_llr_tkeep,
    output logic [TUSER_W-1:0]      m_axis_llr_tuser,
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic                    m_axis_llr_tlast,

    output logic                    irq
);

endmodule
