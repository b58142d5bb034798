// Legal descriptors into the original and the mutated sequencer, whose outputs must agree.
module gmd_det_seq_legal
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned HALF = NUM_STREAMS / 2
) (
    input logic clk,
    input logic rst_n,
    input logic [AXIS_W-1:0] s_axis_vec_tdata,
    input logic s_axis_vec_tvalid,
    input logic s_axis_vec_tlast,
    input logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input logic s_axis_prior_tvalid,
    input logic s_axis_prior_tlast,
    input logic head_valid,
    input desc_t head_desc,
    input logic head_bank,
    input logic head_drain,
    input logic head_ready,
    input logic abort,
    input logic [PKT_ID_W-1:0] abort_id,
    input logic rd_rsp_valid,
    input logic [WORD_W-1:0] rd_rsp_data,
    input logic beat_return,
    input logic rec_done,
    input path_e rec_path
);

  logic gold_s_axis_vec_tready;
  logic gold_s_axis_prior_tready;
  logic gold_head_take;
  logic gold_bank_release;
  logic gold_release_bank;
  logic gold_vec_done;
  logic gold_abort_hit;
  logic gold_abort_miss;
  logic gold_frame_err;
  logic [PKT_ID_W-1:0] gold_frame_err_id;
  logic gold_prior_frame_err;
  logic [PKT_ID_W-1:0] gold_prior_frame_err_id;
  logic gold_rd_req;
  logic gold_rd_bank;
  logic [SC_W-1:0] gold_rd_sc;
  logic gold_rd_word;
  logic gold_det_valid;
  logic gold_det_half;
  logic [NUM_RX-1:0][CPLX_W-1:0] gold_det_y;
  logic [WORD_W-1:0] gold_det_state;
  vec_tag_t gold_det_tag;
  prior_rec_t gold_det_prior;
  logic gold_drsd_valid;
  logic gold_drsd_half;
  logic [NUM_RX-1:0][CPLX_W-1:0] gold_drsd_y;
  logic [WORD_W-1:0] gold_drsd_state;
  vec_tag_t gold_drsd_tag;
  prior_rec_t gold_drsd_prior;
  logic gold_erase_valid;
  logic gold_erase_half;
  logic [HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] gold_erase_llr;
  logic gold_erase_ill;
  vec_tag_t gold_erase_tag;
  logic gate_s_axis_vec_tready;
  logic gate_s_axis_prior_tready;
  logic gate_head_take;
  logic gate_bank_release;
  logic gate_release_bank;
  logic gate_vec_done;
  logic gate_abort_hit;
  logic gate_abort_miss;
  logic gate_frame_err;
  logic [PKT_ID_W-1:0] gate_frame_err_id;
  logic gate_prior_frame_err;
  logic [PKT_ID_W-1:0] gate_prior_frame_err_id;
  logic gate_rd_req;
  logic gate_rd_bank;
  logic [SC_W-1:0] gate_rd_sc;
  logic gate_rd_word;
  logic gate_det_valid;
  logic gate_det_half;
  logic [NUM_RX-1:0][CPLX_W-1:0] gate_det_y;
  logic [WORD_W-1:0] gate_det_state;
  vec_tag_t gate_det_tag;
  prior_rec_t gate_det_prior;
  logic gate_drsd_valid;
  logic gate_drsd_half;
  logic [NUM_RX-1:0][CPLX_W-1:0] gate_drsd_y;
  logic [WORD_W-1:0] gate_drsd_state;
  vec_tag_t gate_drsd_tag;
  prior_rec_t gate_drsd_prior;
  logic gate_erase_valid;
  logic gate_erase_half;
  logic [HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] gate_erase_llr;
  logic gate_erase_ill;
  vec_tag_t gate_erase_tag;

  // ORIGINAL AND MUTANT
  gold #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_vec_tdata(s_axis_vec_tdata),
      .s_axis_vec_tvalid(s_axis_vec_tvalid),
      .s_axis_vec_tlast(s_axis_vec_tlast),
      .s_axis_prior_tdata(s_axis_prior_tdata),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tlast(s_axis_prior_tlast),
      .head_valid(head_valid),
      .head_desc(head_desc),
      .head_bank(head_bank),
      .head_drain(head_drain),
      .head_ready(head_ready),
      .abort(abort),
      .abort_id(abort_id),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .beat_return(beat_return),
      .rec_done(rec_done),
      .rec_path(rec_path),
      .s_axis_vec_tready(gold_s_axis_vec_tready),
      .s_axis_prior_tready(gold_s_axis_prior_tready),
      .head_take(gold_head_take),
      .bank_release(gold_bank_release),
      .release_bank(gold_release_bank),
      .vec_done(gold_vec_done),
      .abort_hit(gold_abort_hit),
      .abort_miss(gold_abort_miss),
      .frame_err(gold_frame_err),
      .frame_err_id(gold_frame_err_id),
      .prior_frame_err(gold_prior_frame_err),
      .prior_frame_err_id(gold_prior_frame_err_id),
      .rd_req(gold_rd_req),
      .rd_bank(gold_rd_bank),
      .rd_sc(gold_rd_sc),
      .rd_word(gold_rd_word),
      .det_valid(gold_det_valid),
      .det_half(gold_det_half),
      .det_y(gold_det_y),
      .det_state(gold_det_state),
      .det_tag(gold_det_tag),
      .det_prior(gold_det_prior),
      .drsd_valid(gold_drsd_valid),
      .drsd_half(gold_drsd_half),
      .drsd_y(gold_drsd_y),
      .drsd_state(gold_drsd_state),
      .drsd_tag(gold_drsd_tag),
      .drsd_prior(gold_drsd_prior),
      .erase_valid(gold_erase_valid),
      .erase_half(gold_erase_half),
      .erase_llr(gold_erase_llr),
      .erase_ill(gold_erase_ill),
      .erase_tag(gold_erase_tag)
  );

  gate #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_vec_tdata(s_axis_vec_tdata),
      .s_axis_vec_tvalid(s_axis_vec_tvalid),
      .s_axis_vec_tlast(s_axis_vec_tlast),
      .s_axis_prior_tdata(s_axis_prior_tdata),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tlast(s_axis_prior_tlast),
      .head_valid(head_valid),
      .head_desc(head_desc),
      .head_bank(head_bank),
      .head_drain(head_drain),
      .head_ready(head_ready),
      .abort(abort),
      .abort_id(abort_id),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .beat_return(beat_return),
      .rec_done(rec_done),
      .rec_path(rec_path),
      .s_axis_vec_tready(gate_s_axis_vec_tready),
      .s_axis_prior_tready(gate_s_axis_prior_tready),
      .head_take(gate_head_take),
      .bank_release(gate_bank_release),
      .release_bank(gate_release_bank),
      .vec_done(gate_vec_done),
      .abort_hit(gate_abort_hit),
      .abort_miss(gate_abort_miss),
      .frame_err(gate_frame_err),
      .frame_err_id(gate_frame_err_id),
      .prior_frame_err(gate_prior_frame_err),
      .prior_frame_err_id(gate_prior_frame_err_id),
      .rd_req(gate_rd_req),
      .rd_bank(gate_rd_bank),
      .rd_sc(gate_rd_sc),
      .rd_word(gate_rd_word),
      .det_valid(gate_det_valid),
      .det_half(gate_det_half),
      .det_y(gate_det_y),
      .det_state(gate_det_state),
      .det_tag(gate_det_tag),
      .det_prior(gate_det_prior),
      .drsd_valid(gate_drsd_valid),
      .drsd_half(gate_drsd_half),
      .drsd_y(gate_drsd_y),
      .drsd_state(gate_drsd_state),
      .drsd_tag(gate_drsd_tag),
      .drsd_prior(gate_drsd_prior),
      .erase_valid(gate_erase_valid),
      .erase_half(gate_erase_half),
      .erase_llr(gate_erase_llr),
      .erase_ill(gate_erase_ill),
      .erase_tag(gate_erase_tag)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // STATE MEMORY RULE
  // A read request in cycle t returns in cycle t + 3, and a reset drops the reads in flight.
  logic [2:0] read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) read_q <= '0;
    else read_q <= {read_q[1:0], gold_rd_req};
  end

  always_comb begin
    assume (rd_rsp_valid == read_q[2]);
  end

  // DESCRIPTOR RULE
  // Job control refuses a descriptor with more streams than the build has, so the head never
  // carries one. Every other input stays free.
  always_comb begin
    if (head_valid) assume (head_desc.num_streams <= STREAM_CNT_W'(NUM_STREAMS));
  end

  // OUTPUTS
  // A payload is compared only with its valid, because the data registers have no reset.
  always_comb begin
    if (reset_seen) begin
      assert (gold_s_axis_vec_tready == gate_s_axis_vec_tready);
      assert (gold_s_axis_prior_tready == gate_s_axis_prior_tready);
      assert (gold_head_take == gate_head_take);
      assert (gold_bank_release == gate_bank_release);
      if (gold_bank_release) assert (gold_release_bank == gate_release_bank);
      assert (gold_vec_done == gate_vec_done);
      assert (gold_abort_hit == gate_abort_hit);
      assert (gold_abort_miss == gate_abort_miss);
      assert (gold_frame_err == gate_frame_err);
      if (gold_frame_err) assert (gold_frame_err_id == gate_frame_err_id);
      assert (gold_prior_frame_err == gate_prior_frame_err);
      if (gold_prior_frame_err) assert (gold_prior_frame_err_id == gate_prior_frame_err_id);
      assert (gold_rd_req == gate_rd_req);
      if (gold_rd_req) begin
        assert (gold_rd_bank == gate_rd_bank);
        assert (gold_rd_sc == gate_rd_sc);
        assert (gold_rd_word == gate_rd_word);
      end
      assert (gold_det_valid == gate_det_valid);
      if (gold_det_valid) begin
        assert (gold_det_half == gate_det_half);
        assert (gold_det_y == gate_det_y);
        assert (gold_det_state == gate_det_state);
        assert (gold_det_tag == gate_det_tag);
        assert (gold_det_prior == gate_det_prior);
      end
      assert (gold_drsd_valid == gate_drsd_valid);
      if (gold_drsd_valid) begin
        assert (gold_drsd_half == gate_drsd_half);
        assert (gold_drsd_y == gate_drsd_y);
        assert (gold_drsd_state == gate_drsd_state);
        assert (gold_drsd_tag == gate_drsd_tag);
        assert (gold_drsd_prior == gate_drsd_prior);
      end
      assert (gold_erase_valid == gate_erase_valid);
      if (gold_erase_valid) begin
        assert (gold_erase_half == gate_erase_half);
        assert (gold_erase_llr == gate_erase_llr);
        assert (gold_erase_ill == gate_erase_ill);
        assert (gold_erase_tag == gate_erase_tag);
      end
    end
  end

endmodule

// Port shells of gmd_det_seq_flat, replaced by the flattened original and mutant before the proof
(* blackbox *)
module gold
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned HALF = NUM_STREAMS / 2
) (
    input logic clk,
    input logic rst_n,
    input logic [AXIS_W-1:0] s_axis_vec_tdata,
    input logic s_axis_vec_tvalid,
    output logic s_axis_vec_tready,
    input logic s_axis_vec_tlast,
    input logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input logic s_axis_prior_tvalid,
    output logic s_axis_prior_tready,
    input logic s_axis_prior_tlast,
    input logic head_valid,
    input desc_t head_desc,
    input logic head_bank,
    input logic head_drain,
    input logic head_ready,
    input logic abort,
    input logic [PKT_ID_W-1:0] abort_id,
    output logic head_take,
    output logic bank_release,
    output logic release_bank,
    output logic vec_done,
    output logic abort_hit,
    output logic abort_miss,
    output logic frame_err,
    output logic [PKT_ID_W-1:0] frame_err_id,
    output logic prior_frame_err,
    output logic [PKT_ID_W-1:0] prior_frame_err_id,
    output logic rd_req,
    output logic rd_bank,
    output logic [SC_W-1:0] rd_sc,
    output logic rd_word,
    input logic rd_rsp_valid,
    input logic [WORD_W-1:0] rd_rsp_data,
    output logic det_valid,
    output logic det_half,
    output logic [NUM_RX-1:0][CPLX_W-1:0] det_y,
    output logic [WORD_W-1:0] det_state,
    output vec_tag_t det_tag,
    output prior_rec_t det_prior,
    output logic drsd_valid,
    output logic drsd_half,
    output logic [NUM_RX-1:0][CPLX_W-1:0] drsd_y,
    output logic [WORD_W-1:0] drsd_state,
    output vec_tag_t drsd_tag,
    output prior_rec_t drsd_prior,
    output logic erase_valid,
    output logic erase_half,
    output logic [HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] erase_llr,
    output logic erase_ill,
    output vec_tag_t erase_tag,
    input logic beat_return,
    input logic rec_done,
    input path_e rec_path
);
endmodule

(* blackbox *)
module gate
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024,
    localparam int unsigned WORD_W = state_word_w(NUM_RX),
    localparam int unsigned AXIS_W = CPLX_W * ((NUM_RX > NUM_STREAMS) ? NUM_RX : NUM_STREAMS),
    localparam int unsigned HALF = NUM_STREAMS / 2
) (
    input logic clk,
    input logic rst_n,
    input logic [AXIS_W-1:0] s_axis_vec_tdata,
    input logic s_axis_vec_tvalid,
    output logic s_axis_vec_tready,
    input logic s_axis_vec_tlast,
    input logic [PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input logic s_axis_prior_tvalid,
    output logic s_axis_prior_tready,
    input logic s_axis_prior_tlast,
    input logic head_valid,
    input desc_t head_desc,
    input logic head_bank,
    input logic head_drain,
    input logic head_ready,
    input logic abort,
    input logic [PKT_ID_W-1:0] abort_id,
    output logic head_take,
    output logic bank_release,
    output logic release_bank,
    output logic vec_done,
    output logic abort_hit,
    output logic abort_miss,
    output logic frame_err,
    output logic [PKT_ID_W-1:0] frame_err_id,
    output logic prior_frame_err,
    output logic [PKT_ID_W-1:0] prior_frame_err_id,
    output logic rd_req,
    output logic rd_bank,
    output logic [SC_W-1:0] rd_sc,
    output logic rd_word,
    input logic rd_rsp_valid,
    input logic [WORD_W-1:0] rd_rsp_data,
    output logic det_valid,
    output logic det_half,
    output logic [NUM_RX-1:0][CPLX_W-1:0] det_y,
    output logic [WORD_W-1:0] det_state,
    output vec_tag_t det_tag,
    output prior_rec_t det_prior,
    output logic drsd_valid,
    output logic drsd_half,
    output logic [NUM_RX-1:0][CPLX_W-1:0] drsd_y,
    output logic [WORD_W-1:0] drsd_state,
    output vec_tag_t drsd_tag,
    output prior_rec_t drsd_prior,
    output logic erase_valid,
    output logic erase_half,
    output logic [HALF-1:0][MAX_SYM_BITS-1:0][LLR_W-1:0] erase_llr,
    output logic erase_ill,
    output vec_tag_t erase_tag,
    input logic beat_return,
    input logic rec_done,
    input path_e rec_path
);
endmodule
