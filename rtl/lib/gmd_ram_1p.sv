// One-port synchronous RAM wrapper, in flops or tiled onto the platform's one-port macros.
module gmd_ram_1p
  import gmd_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 1280,
    parameter int unsigned DEPTH = 2048,
    // Copies of the controls, each driving every ADDR_COPIES-th macro column
    parameter int unsigned ADDR_COPIES = 1
) (
    input  logic                                      clk,
    input  logic [ADDR_COPIES-1:0]                    en,
    input  logic [ADDR_COPIES-1:0]                    we,
    input  logic [ADDR_COPIES-1:0][$clog2(DEPTH)-1:0] addr,
    input  logic [      WIDTH-1:0]                    wdata,
    output logic [      WIDTH-1:0]                    rdata
);

  // MACRO CHOICE
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
  localparam ram_macro_t MACRO = pick_macro(1'b0, WIDTH, DEPTH);

  if (!USE_MACRO) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en[0]) begin
        if (we[0]) begin
          mem[addr[0]] <= wdata;
        end else begin
          rdata <= mem[addr[0]];
        end
      end
    end

    if (ADDR_COPIES > 1) begin : g_unused_copies
      logic unused_copies;
      assign unused_copies = ^{en[ADDR_COPIES-1:1], we[ADDR_COPIES-1:1], addr[ADDR_COPIES-1:1]};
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

    logic [ADDR_COPIES-1:0][ROW_W-1:0] row;
    logic [WORD_W-1:0] padded_wdata;
    logic [WORD_W-1:0] row_rdata[ROW_SLOTS];
    logic [WORD_W-1:0] macro_rdata;

    assign padded_wdata = WORD_W'(wdata);

    for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
      if (r < ROWS) begin : g_used
        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int unsigned COPY = c % ADDR_COPIES;

          gmd_ram_1p_macro #(
              .WIDTH(MACRO_W),
              .DEPTH(MACRO_D)
          ) u_macro (
              .clk  (clk),
              .ce   (en[COPY] && row[COPY] == ROW_W'(r)),
              .we   (we[COPY]),
              .addr (MACRO_AW'(addr[COPY])),
              .wdata(padded_wdata[c*MACRO_W+:MACRO_W]),
              .rdata(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end else begin : g_empty
        assign row_rdata[r] = '0;
      end
    end

    // READ DATA
    // The macro output is defined only in the cycle after a read, so the wrapper keeps its own
    // copy and shows that after a write or an idle cycle. These registers start unknown and
    // need no reset because the array content is undefined until written.
    logic fresh;
    logic [WIDTH-1:0] held;

    always_ff @(posedge clk) begin
      fresh <= en[0] && !we[0];
      if (fresh) held <= macro_rdata[WIDTH-1:0];
    end

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;

      for (genvar k = 0; k < ADDR_COPIES; k++) begin : g_copy
        assign row[k] = ROW_W'(addr[k][ADDR_W-1:MACRO_AW]);
      end

      always_ff @(posedge clk) begin
        if (en[0] && !we[0]) read_row <= row[0];
      end

      assign macro_rdata = row_rdata[read_row];
    end else begin : g_one_row
      assign row = '0;
      assign macro_rdata = row_rdata[0];
    end

    if (ADDR_COPIES > COLUMNS) begin : g_unused_copies
      logic unused_copies;
      assign unused_copies = ^{en[ADDR_COPIES-1:COLUMNS], we[ADDR_COPIES-1:COLUMNS],
                               addr[ADDR_COPIES-1:COLUMNS]};
    end

    assign rdata = fresh ? macro_rdata[WIDTH-1:0] : held;

    if (WORD_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^macro_rdata[WORD_W-1:WIDTH];
    end

  end

endmodule
