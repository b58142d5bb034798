// Flat-port wrapper of gmd_llr_assembler for the unit test.
module gmd_llr_assembler_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned HALF = NUM_STREAMS / 2,
    localparam int unsigned TAG_W = $bits(vec_tag_t),
    localparam int unsigned HALF_LLR_W = HALF * MAX_SYM_BITS * LLR_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  demap_valid,
    input  logic                  demap_half,
    input  logic [HALF_LLR_W-1:0] demap_llr,
    input  logic                  demap_ill,
    input  logic [     TAG_W-1:0] demap_tag,
    input  logic                  drsd_valid,
    input  logic                  drsd_half,
    input  logic [HALF_LLR_W-1:0] drsd_llr,
    input  logic                  drsd_ill,
    input  logic [     TAG_W-1:0] drsd_tag,
    input  logic                  erase_valid,
    input  logic                  erase_half,
    input  logic [HALF_LLR_W-1:0] erase_llr,
    input  logic                  erase_ill,
    input  logic [     TAG_W-1:0] erase_tag,
    output logic                  beat_return,
    output logic                  rec_done,
    output logic [           1:0] rec_path,
    output logic                  cmpl_rec,
    output logic [  PKT_ID_W-1:0] cmpl_rec_id,
    output logic                  cmpl_rec_erasure,
    output logic                  cmpl_rec_last,
    output logic [LLR_BEAT_W-1:0] m_axis_llr_tdata,
    output logic [ LLR_LANES-1:0] m_axis_llr_tkeep,
    output logic [   TUSER_W-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic                  m_axis_llr_tlast
);

  gmd_llr_if #(.LANES(HALF)) demap_if ();
  gmd_llr_if #(.LANES(HALF)) drsd_if ();
  gmd_llr_if #(.LANES(HALF)) erase_if ();
  gmd_credit_if credit_if ();
  gmd_cmpl_if cmpl_if ();

  assign demap_if.valid = demap_valid;
  assign demap_if.half = demap_half;
  assign demap_if.llr = demap_llr;
  assign demap_if.ill = demap_ill;
  assign demap_if.tag = vec_tag_t'(demap_tag);
  assign drsd_if.valid = drsd_valid;
  assign drsd_if.half = drsd_half;
  assign drsd_if.llr = drsd_llr;
  assign drsd_if.ill = drsd_ill;
  assign drsd_if.tag = vec_tag_t'(drsd_tag);
  assign erase_if.valid = erase_valid;
  assign erase_if.half = erase_half;
  assign erase_if.llr = erase_llr;
  assign erase_if.ill = erase_ill;
  assign erase_if.tag = vec_tag_t'(erase_tag);

  assign beat_return = credit_if.beat_return;
  assign rec_done = credit_if.rec_done;
  assign rec_path = credit_if.rec_path;
  assign cmpl_rec = cmpl_if.rec;
  assign cmpl_rec_id = cmpl_if.rec_id;
  assign cmpl_rec_erasure = cmpl_if.rec_erasure;
  assign cmpl_rec_last = cmpl_if.rec_last;

  gmd_llr_assembler #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_llr_assembler (
      .clk              (clk),
      .rst_n            (rst_n),
      .demap            (demap_if),
      .drsd             (drsd_if),
      .erase            (erase_if),
      .credit           (credit_if),
      .cmpl             (cmpl_if),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tlast (m_axis_llr_tlast)
  );

endmodule
