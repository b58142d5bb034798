// Delay line of folded rows and their noise variances, four rows per word, until G is formed.
module gmd_inv_hline
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_RX      = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned SLOTS       = 32  // subcarriers kept per bank
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
           gmd_row_if.dst                                         rows,
    input  logic                                                  rd_en,
    input  logic                                                  rd_bank,
    input  logic          [SC_W-1:0]                              rd_sc,
    input  logic                                                  rd_group,  // rows 4 to 7
    output logic          [ DIM-1:0][NUM_STREAMS-1:0][CPLX_W-1:0] rd_rows,
    output logic          [ DIM-1:0][    NOISE_W-1:0]              rd_vars
);

  localparam int unsigned GROUPS = (NUM_RX > DIM) ? 2 : 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned DEPTH = BANKS * SLOTS * GROUPS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FOLD_W = NUM_STREAMS * CPLX_W;
  localparam int unsigned ROW_W = NOISE_W + FOLD_W;  // variance above the folded row
  localparam int unsigned WORD_W = DIM * ROW_W;

  function automatic logic [ADDR_W-1:0] address(input logic bank, input logic [SLOT_W-1:0] slot,
                                                input logic group);
    if (GROUPS > 1) return ADDR_W'({bank, slot, group});
    return ADDR_W'({bank, slot});
  endfunction

  // INPUT REGISTERS
  // The row index picks a slot of the assembled word, so the rows are registered at the port
  // before that decode.
  logic                           in_valid;
  logic [$clog2(NUM_RX)-1:0]      in_row;
  logic                           in_last_row;
  logic [ROW_W-1:0]               in_fold;  // with its variance
  logic                           in_bank;
  logic [SLOT_W-1:0]              in_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= rows.valid;
  end

  always_ff @(posedge clk) begin
    in_row      <= rows.row;
    in_last_row <= rows.last_row;
    in_fold     <= {rows.noise_var, rows.h_fold};
    in_bank     <= rows.tag.bank;
    in_slot     <= rows.tag.sc[SLOT_W-1:0];
  end

  // ROW ASSEMBLY
  // Row slots above the last row of a group stay zero, which pads the two-antenna build.
  logic [DIM-1:0][ROW_W-1:0] held;
  logic [DIM-1:0][ROW_W-1:0] word;
  logic [    1:0]            slot;
  logic                      group;
  logic                      write;

  assign slot  = 2'(in_row % DIM);
  assign group = (GROUPS > 1) ? (int'(in_row) >= DIM) : 1'b0;
  assign write = in_valid && (slot == 2'(DIM - 1) || in_last_row);

  always_comb begin
    word = held;
    for (int unsigned s = 0; s < DIM; s++) begin
      if (slot == 2'(s)) word[s] = in_fold;
      else if (slot == 2'd0) word[s] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) held <= word;
  end

  // STORAGE
  logic [DIM-1:0][ROW_W-1:0] rd_word;

  gmd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(address(in_bank, in_slot, group)),
      .wdata(word),
      .re   (rd_en),
      .raddr(address(rd_bank, rd_sc[SLOT_W-1:0], rd_group)),
      .rdata(rd_word)
  );

  always_comb begin
    for (int unsigned s = 0; s < DIM; s++) begin
      rd_rows[s] = rd_word[s][FOLD_W-1:0];
      rd_vars[s] = rd_word[s][ROW_W-1:FOLD_W];
    end
  end

  logic unused_sc;
  assign unused_sc = ^rd_sc[SC_W-1:SLOT_W];

endmodule
