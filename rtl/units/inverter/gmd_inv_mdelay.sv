// Ring of matrices on a two-port RAM, read back a fixed number of writes later.
module gmd_inv_mdelay #(
    parameter int unsigned WIDTH = 776,
    parameter int unsigned LAG = 2  // writes between an item's write and its read, itself included
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    output logic [WIDTH-1:0] rd_data
);

  localparam int unsigned DEPTH = 2 ** $clog2(LAG + 1);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [ADDR_W-1:0] wr_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) wr_ptr <= '0;
    else if (wr_en) wr_ptr <= wr_ptr + 1'b1;
  end

  gmd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (wr_en),
      .waddr(wr_ptr),
      .wdata(wr_data),
      .re   (rd_en),
      .raddr(wr_ptr - ADDR_W'(LAG)),
      .rdata(rd_data)
  );

endmodule
