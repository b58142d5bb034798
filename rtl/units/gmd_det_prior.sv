// Prior stream of the detection sequencer: pass framing and a two-record buffer.
module gmd_det_prior
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned REC_BEATS = (NUM_STREAMS * MAX_SYM_BITS > LLR_LANES) ? 2 : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [               PRIOR_BEAT_W-1:0] s_axis_prior_tdata,
    input  logic                                   s_axis_prior_tvalid,
    output logic                                   s_axis_prior_tready,
    input  logic                                   s_axis_prior_tlast,

    // HEAD OF THE DETECTION ORDER
    input  logic                                   head_valid,
    input  logic                                   head_prior,
    input  logic [                   PKT_ID_W-1:0] head_id,
    input  logic [                   SC_CNT_W-1:0] head_num_sc,
    input  logic [                      SYM_W-1:0] head_num_sym,
    input  logic                                   head_two_beats,
    input  logic                                   head_take,

    // RECORDS
    output logic                                   rec_ready,
    output logic                                   rec_cut,  // last record of a pass cut short
    output logic                                   rec_zero,  // cut before its last beat
    input  logic                                   rec_pop,
    output logic [REC_BEATS-1:0][PRIOR_BEAT_W-1:0] popped,  // record popped in the last cycle

    // FRAMING
    output logic                                   frame_err,
    output logic [                   PKT_ID_W-1:0] frame_err_id
);

  localparam int unsigned SLOTS = 2;

  // PASS ON THE STREAM
  logic open;  // beats of pass_id are taken
  logic on_head;  // that pass is still the head entry, open or finished
  logic discard;  // beats are dropped up to the next tlast
  logic [PKT_ID_W-1:0] pass_id;
  logic [SC_CNT_W-1:0] pass_num_sc;
  logic [SYM_W-1:0] pass_num_sym;
  logic pass_two_beats;
  logic [SC_W-1:0] sc;
  logic [SYM_W-1:0] sym;
  logic sc_end;
  logic sym_end;
  logic beat;  // the next beat is beat 1 of its record

  // RECORD BUFFER
  logic [SLOTS-1:0][REC_BEATS-1:0][PRIOR_BEAT_W-1:0] slot_data;
  logic [SLOTS-1:0] slot_cut;
  logic [SLOTS-1:0] slot_zero;
  logic wr_slot;
  logic rd_slot;
  logic [1:0] full;  // closed records waiting

  logic closing;
  logic open_pass;
  logic space;
  logic beat_take;
  logic data_take;
  logic rec_end;
  logic pass_end;
  logic early;
  logic missing;
  logic entry_end;
  logic fault;
  logic fault_held;  // fault of a pass opened ahead, reported after its head_take

  // HANDSHAKE
  assign space = beat || full != 2'(SLOTS);
  assign s_axis_prior_tready = rst_n && (discard || (open && space));
  assign beat_take = s_axis_prior_tvalid && s_axis_prior_tready;
  assign data_take = beat_take && !discard;
  assign rec_end = data_take && (!pass_two_beats || beat);
  assign pass_end = rec_end && sc_end && sym_end;
  assign early = data_take && s_axis_prior_tlast && !pass_end;
  assign missing = pass_end && !s_axis_prior_tlast;
  assign entry_end = rec_end || early;
  assign closing = pass_end || early;

  // PASS OPEN AND CLOSE
  // The head entry is opened as soon as the active pass has all its records, also in the cycle of
  // the active pass's last beat, so that back-to-back passes with priors keep their rate. An entry
  // opened ahead stays the head until head_take, and nothing further opens before that.
  assign open_pass = !on_head && (!open || closing) && head_valid && head_prior;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      on_head <= 1'b0;
    end else if (open_pass) begin
      open <= 1'b1;
      on_head <= !head_take;
    end else begin
      if (head_take) on_head <= 1'b0;
      if (closing) open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (missing) begin
      discard <= 1'b1;
    end else if (beat_take && s_axis_prior_tlast) begin
      discard <= 1'b0;
    end
  end

  // RECORD COUNTING
  always_ff @(posedge clk) begin
    if (open_pass) begin
      pass_id <= head_id;
      pass_num_sc <= head_num_sc;
      pass_num_sym <= head_num_sym;
      pass_two_beats <= head_two_beats;
      sc <= '0;
      sym <= '0;
      sc_end <= head_num_sc == SC_CNT_W'(1);
      sym_end <= head_num_sym == SYM_W'(1);
      beat <= 1'b0;
    end else if (data_take) begin
      beat <= !rec_end;
      if (rec_end) begin
        if (sc_end) begin
          sc <= '0;
          sc_end <= pass_num_sc == SC_CNT_W'(1);
          sym <= sym + 1'b1;
          sym_end <= (SYM_W + 1)'(sym) + (SYM_W + 1)'(2) == (SYM_W + 1)'(pass_num_sym);
        end else begin
          sc <= sc + 1'b1;
          sc_end <= SC_CNT_W'(sc) + SC_CNT_W'(2) == pass_num_sc;
        end
      end
    end
  end

  // RECORD BUFFER
  always_ff @(posedge clk) begin
    for (int b = 0; b < REC_BEATS; b++) begin
      if (data_take && beat == 1'(b)) slot_data[wr_slot][b] <= s_axis_prior_tdata;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_end) begin
      slot_cut[wr_slot]  <= early;
      slot_zero[wr_slot] <= !rec_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot <= 1'b0;
      rd_slot <= 1'b0;
      full <= '0;
    end else begin
      wr_slot <= wr_slot ^ entry_end;
      rd_slot <= rd_slot ^ rec_pop;
      full <= full + 2'(entry_end) - 2'(rec_pop);
    end
  end

  assign rec_ready = full != '0;
  assign rec_cut = slot_cut[rd_slot];
  assign rec_zero = slot_zero[rd_slot];

  // The slot popped in the last cycle is read in this one. A beat can only be written into it
  // from this cycle on, so the read sees the popped record.
  assign popped = slot_data[!rd_slot];

  // FRAMING
  // Job control marks the started packet, so a fault of a pass opened ahead waits for its
  // head_take. Nothing else opens before then, so one register holds it.
  assign fault = early || missing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_err  <= 1'b0;
      fault_held <= 1'b0;
    end else begin
      frame_err  <= (fault && (!on_head || head_take)) || (fault_held && head_take);
      fault_held <= (fault && on_head && !head_take) || (fault_held && !head_take);
    end
  end

  always_ff @(posedge clk) begin
    if (fault || fault_held) frame_err_id <= pass_id;
  end

endmodule
