// Flat-port wrapper of gmd_state_mem for the unit test.
module gmd_state_mem_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 16,
    localparam int unsigned WORD_W = state_word_w(NUM_RX)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               wr_valid,
    input  logic               wr_bank,
    input  logic [   SC_W-1:0] wr_sc,
    input  logic               wr_word,
    input  logic [ WORD_W-1:0] wr_data,
    input  logic               wr_last_sc,
    input  logic               wr_ill,
    input  logic [2*BANKS-1:0] bank_state,
    input  logic [  BANKS-1:0] bank_squash,
    output logic               retire,
    output logic               retire_bank,
    output logic               retire_last,
    output logic               retire_ill,
    output logic               retire_dropped,
    input  logic               rd_req,
    input  logic               rd_bank,
    input  logic [   SC_W-1:0] rd_sc,
    input  logic               rd_word,
    output logic               rd_rsp_valid,
    output logic [ WORD_W-1:0] rd_rsp_data
);

  gmd_state_wr_if #(.WORD_W(WORD_W)) wr_if ();
  gmd_bank_if bank_if ();
  gmd_state_rd_if #(.WORD_W(WORD_W)) rd_if ();

  assign wr_if.valid = wr_valid;
  assign wr_if.bank = wr_bank;
  assign wr_if.sc = wr_sc;
  assign wr_if.word = wr_word;
  assign wr_if.data = wr_data;
  assign wr_if.last_sc = wr_last_sc;
  assign wr_if.ill = wr_ill;

  assign bank_if.state = bank_state;
  assign bank_if.squash = bank_squash;
  assign retire = bank_if.retire;
  assign retire_bank = bank_if.retire_bank;
  assign retire_last = bank_if.retire_last;
  assign retire_ill = bank_if.retire_ill;
  assign retire_dropped = bank_if.retire_dropped;

  assign rd_if.req = rd_req;
  assign rd_if.bank = rd_bank;
  assign rd_if.sc = rd_sc;
  assign rd_if.word = rd_word;
  assign rd_rsp_valid = rd_if.rsp_valid;
  assign rd_rsp_data = rd_if.rsp_data;

  gmd_state_mem #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_SUBCARRIERS(MAX_SUBCARRIERS)
  ) u_state_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (wr_if),
      .bank (bank_if),
      .rd   (rd_if)
  );

endmodule
