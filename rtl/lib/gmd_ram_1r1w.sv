// Two-port RAM wrapper, one read and one write port, in flops or tiled onto register file macros.
module gmd_ram_1r1w
  import gmd_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    // Copies of the read controls, each driving every RADDR_COPIES-th macro column
    parameter int unsigned RADDR_COPIES = 1
) (
    input  logic                                        clk,
    input  logic                                        we,
    input  logic [$clog2(DEPTH)-1:0]                    waddr,
    input  logic [        WIDTH-1:0]                    wdata,
    input  logic [ RADDR_COPIES-1:0]                    re,
    input  logic [ RADDR_COPIES-1:0][$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0]                    rdata
);

  // MACRO CHOICE
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
  localparam ram_macro_t MACRO = pick_macro(1'b1, WIDTH, DEPTH);

  if (!USE_MACRO) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re[0]) rdata <= mem[raddr[0]];
    end

    if (RADDR_COPIES > 1) begin : g_unused_copies
      logic unused_copies;
      assign unused_copies = ^{re[RADDR_COPIES-1:1], raddr[RADDR_COPIES-1:1]};
    end

  end else begin : g_macros

    // TILING
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned MACRO_W = MACRO.width;
    localparam int unsigned MACRO_D = MACRO.depth;
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_W);
    localparam int unsigned ROWS = tiles(DEPTH, MACRO_D);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
    localparam int unsigned WORD_W = COLUMNS * MACRO_W;

    // WRITE STAGING
    // Writes reach the macros one cycle late and reads of the staged word take it from here, so
    // a read in the cycle of a write still returns the old word. The macro may then read the word
    // it is writing, and its undefined output is not shown. The staging flag needs no reset
    // because a stray first write can only hit a word that was never written.
    logic staged;
    logic [ADDR_W-1:0] staged_addr;
    logic [WIDTH-1:0] staged_data;
    logic staged_hit;

    always_ff @(posedge clk) begin
      staged <= we;
      if (we) begin
        staged_addr <= waddr;
        staged_data <= wdata;
      end
    end

    assign staged_hit = staged && staged_addr == raddr[0];

    // Every macro column has its own copy of the staged write controls, so no flop drives
    // the address pins of more than one column.
    logic [COLUMNS-1:0] column_we;
    logic [COLUMNS-1:0][ADDR_W-1:0] column_waddr;

    always_ff @(posedge clk) begin
      for (int c = 0; c < COLUMNS; c++) begin
        column_we[c] <= we;
        if (we) column_waddr[c] <= waddr;
      end
    end

    // MACROS
    logic [COLUMNS-1:0][ROW_W-1:0] write_row;
    logic [RADDR_COPIES-1:0][ROW_W-1:0] read_row;
    logic [WORD_W-1:0] padded_wdata;
    logic [WORD_W-1:0] row_rdata[ROW_SLOTS];
    logic [WORD_W-1:0] macro_rdata;

    assign padded_wdata = WORD_W'(staged_data);

    for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
      if (r < ROWS) begin : g_used
        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int unsigned COPY = c % RADDR_COPIES;

          gmd_ram_1r1w_macro #(
              .WIDTH(MACRO_W),
              .DEPTH(MACRO_D)
          ) u_macro (
              .clk  (clk),
              .we   (column_we[c] && write_row[c] == ROW_W'(r)),
              .waddr(MACRO_AW'(column_waddr[c])),
              .wdata(padded_wdata[c*MACRO_W+:MACRO_W]),
              .re   (re[COPY] && read_row[COPY] == ROW_W'(r)),
              .raddr(MACRO_AW'(raddr[COPY])),
              .rdata(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end else begin : g_empty
        assign row_rdata[r] = '0;
      end
    end

    // READ DATA
    // The macro output is shown only after a read that missed the staged word. Otherwise the
    // wrapper shows its own copy, which every read loads with the staged word and a cycle
    // without a read loads with the last macro word. The address compare then drives a single
    // flop rather than the macro enables and the copy.
    logic from_macro;
    logic [WIDTH-1:0] held;

    always_ff @(posedge clk) begin
      from_macro <= re[0] && !staged_hit;
      if (re[0]) held <= staged_data;
      else if (from_macro) held <= macro_rdata[WIDTH-1:0];
    end

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] out_row;

      for (genvar c = 0; c < COLUMNS; c++) begin : g_write_row
        assign write_row[c] = ROW_W'(column_waddr[c][ADDR_W-1:MACRO_AW]);
      end
      for (genvar k = 0; k < RADDR_COPIES; k++) begin : g_read_row
        assign read_row[k] = ROW_W'(raddr[k][ADDR_W-1:MACRO_AW]);
      end

      always_ff @(posedge clk) begin
        if (re[0]) out_row <= read_row[0];
      end

      assign macro_rdata = row_rdata[out_row];
    end else begin : g_one_row
      assign write_row   = '0;
      assign read_row    = '0;
      assign macro_rdata = row_rdata[0];
    end

    if (RADDR_COPIES > COLUMNS) begin : g_unused_copies
      logic unused_copies;
      assign unused_copies = ^{re[RADDR_COPIES-1:COLUMNS], raddr[RADDR_COPIES-1:COLUMNS]};
    end

    assign rdata = from_macro ? macro_rdata[WIDTH-1:0] : held;

    if (WORD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^macro_rdata[WORD_W-1:WIDTH];
    end

  end

endmodule
