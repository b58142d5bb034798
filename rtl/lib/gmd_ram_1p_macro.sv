// One platform one-port macro, picked by its word count and width.
module gmd_ram_1p_macro #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (WIDTH == 21 && DEPTH == 64) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 25 && DEPTH == 64) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 28 && DEPTH == 64) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 256 && DEPTH == 64) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 32 && DEPTH == 256) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 34 && DEPTH == 256) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 256 && DEPTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 39 && DEPTH == 2048) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_none
    $error("gmd_ram_1p_macro: no one-port macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
