// Bank ownership and read latency of gmd_state_mem, bound to every instance.
module gmd_state_mem_chk
  import gmd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    wr_valid,
    input logic                    wr_bank,
    input logic                    wr_word,
    input bank_state_e [BANKS-1:0] bank_state,
    input logic        [BANKS-1:0] bank_squash,
    input logic                    retire,
    input logic                    rd_req,
    input logic                    rd_bank,
    input logic                    rsp_valid,
    input logic                    ram_write,
    input logic                    ram_write_bank,
    input logic                    ram_read,
    input logic                    ram_read_bank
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

  localparam int unsigned STATE_RD_LAT = 3;

  // BANK EXCLUSIVITY
  no_write_while_draining :
  assert property (@(posedge clk) disable iff (!armed)
      wr_valid && !bank_squash[wr_bank] |-> bank_state[wr_bank] != BANK_DRAINING);

  no_read_while_filling :
  assert property (@(posedge clk) disable iff (!armed)
      rd_req |-> bank_state[rd_bank] != BANK_FILLING);

  // Preprocessing writes only the bank it fills and detection reads only the bank it drains,
  // so no bank is ever written while it is read.
  write_only_filling :
  assert property (@(posedge clk) disable iff (!armed)
      wr_valid && !bank_squash[wr_bank] |-> bank_state[wr_bank] == BANK_FILLING);

  read_only_draining :
  assert property (@(posedge clk) disable iff (!armed)
      rd_req |-> bank_state[rd_bank] == BANK_DRAINING);

  no_write_while_read :
  assert property (@(posedge clk) disable iff (!armed)
      ram_write && ram_read |-> ram_write_bank != ram_read_bank);

  // LATENCIES
  read_latency :
  assert property (@(posedge clk) disable iff (!armed) rd_req |-> ##STATE_RD_LAT rsp_valid);

  no_response_without_request :
  assert property (@(posedge clk) disable iff (!armed) rsp_valid |-> $past(rd_req, STATE_RD_LAT));

  retire_after_word1 :
  assert property (@(posedge clk) disable iff (!armed) wr_valid && wr_word |=> retire);

  retire_only_after_word1 :
  assert property (@(posedge clk) disable iff (!armed) retire |-> $past(wr_valid && wr_word));

  // COVER POINTS
  write_and_read_together :
  cover property (@(posedge clk) disable iff (!armed) ram_write && ram_read);

  squashed_write :
  cover property (@(posedge clk) disable iff (!armed) wr_valid && bank_squash[wr_bank]);

endmodule

bind gmd_state_mem gmd_state_mem_chk u_state_mem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (wr.valid),
    .wr_bank       (wr.bank),
    .wr_word       (wr.word),
    .bank_state    (bank.state),
    .bank_squash   (bank.squash),
    .retire        (bank.retire),
    .rd_req        (rd.req),
    .rd_bank       (rd.bank),
    .rsp_valid     (rd.rsp_valid),
    .ram_write     (wr_valid),
    .ram_write_bank(wr_bank),
    .ram_read      (rd_valid),
    .ram_read_bank (rd_bank)
);
