// Two-bank channel-state memory between preprocessing and detection.
module gmd_state_mem
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    // verilator lint_off UNUSEDPARAM
    // The word layout depends on the antennas only, but all detection units take the same parameters.
    parameter int unsigned NUM_STREAMS = 8,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned MAX_SUBCARRIERS = 1024
) (
    input logic               clk,
    input logic               rst_n,
          gmd_state_wr_if.dst wr,
          gmd_bank_if.mem     bank,
          gmd_state_rd_if.mem rd
);

  localparam int unsigned WORD_W = state_word_w(NUM_RX);
  localparam int unsigned DEPTH = STATE_WORDS * MAX_SUBCARRIERS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COPIES = 8;  // at least the macro columns of a bank

  logic              wr_drop;
  logic              wr_valid;  // write register, not dropped
  logic              wr_bank;

  logic              rd_valid;  // read request register
  logic              rd_bank;

  logic              ram_valid;  // read in the RAM this cycle
  logic              ram_bank;

  logic [WORD_W-1:0] wr_data;
  logic [WORD_W-1:0] bank_rdata[BANKS];

  // WRITE REGISTER
  // A write into a draining bank is dropped like a squashed one, so that an upstream fault
  // cannot corrupt the packet under detection. The checker still flags it.
  assign wr_drop = bank.squash[wr.bank] || (bank.state[wr.bank] == BANK_DRAINING);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= wr.valid && !wr_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (wr.valid) begin
      wr_bank <= wr.bank;
      wr_data <= wr.data;
    end
  end

  // The write register's valid and bank are read only by the checker.
  logic unused_write;
  assign unused_write = ^{wr_valid, wr_bank};

  // RETIRE EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.retire <= 1'b0;
    end else begin
      bank.retire <= wr.valid && wr.word;
    end
  end

  always_ff @(posedge clk) begin
    if (wr.valid && wr.word) begin
      bank.retire_bank <= wr.bank;
      bank.retire_last <= wr.last_sc;
      bank.retire_ill <= wr.ill;
      bank.retire_dropped <= bank.squash[wr.bank];
    end
  end

  // READ REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid  <= 1'b0;
      ram_valid <= 1'b0;
    end else begin
      rd_valid  <= rd.req;
      ram_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.req) rd_bank <= rd.bank;
    if (rd_valid) ram_bank <= rd_bank;
  end

  // BANKS
  // Each bank's access is chosen ahead of its registers, and the registers are copied per
  // macro column, because one flop cannot drive the address pins of a whole bank in time.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                          write;
    logic                          read;
    logic [ ADDR_W-1:0]            addr;
    logic [ COPIES-1:0]            en_q;
    logic [ COPIES-1:0]            we_q;
    logic [ COPIES-1:0][ADDR_W-1:0] addr_q;

    assign write = wr.valid && !wr_drop && (wr.bank == 1'(b));
    assign read  = rd.req && (rd.bank == 1'(b));
    assign addr  = write ? ADDR_W'({wr.sc, wr.word}) : ADDR_W'({rd.sc, rd.word});

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en_q <= '0;
      end else begin
        en_q <= {COPIES{write || read}};
      end
    end

    always_ff @(posedge clk) begin
      if (write || read) begin
        we_q   <= {COPIES{write}};
        addr_q <= {COPIES{addr}};
      end
    end

    gmd_ram_1p #(
        .WIDTH      (WORD_W),
        .DEPTH      (DEPTH),
        .ADDR_COPIES(COPIES)
    ) u_ram (
        .clk  (clk),
        .en   (en_q),
        .we   (we_q),
        .addr (addr_q),
        .wdata(wr_data),
        .rdata(bank_rdata[b])
    );
  end

  // READ RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.rsp_valid <= 1'b0;
    end else begin
      rd.rsp_valid <= ram_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_valid) rd.rsp_data <= bank_rdata[ram_bank];
  end

endmodule
