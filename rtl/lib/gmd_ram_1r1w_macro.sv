// One platform register file macro, picked by its word count and width.
module gmd_ram_1r1w_macro #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  if (WIDTH == 46 && DEPTH == 32) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1),
        .rdata_out(rdata)
    );
  end else if (WIDTH == 64 && DEPTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1),
        .rdata_out(rdata)
    );
  end else if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1),
        .rdata_out(rdata)
    );
  end else begin : g_none
    $error("gmd_ram_1r1w_macro: no register file macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
