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
  localparam int unsigned READ_COPIES = 4;

  logic [ADDR_W-1:0] wr_ptr;
  logic [READ_COPIES-1:0][ADDR_W-1:0] rd_ptr;

  // The read pointer trails the write pointer by LAG. Its copies each drive a share of the
  // macro columns, because one flop cannot reach the read address pins of all of them in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      for (int k = 0; k < READ_COPIES; k++) rd_ptr[k] <= ADDR_W'(0) - ADDR_W'(LAG);
    end else if (wr_en) begin
      wr_ptr <= wr_ptr + 1'b1;
      for (int k = 0; k < READ_COPIES; k++) rd_ptr[k] <= rd_ptr[k] + 1'b1;
    end
  end

  gmd_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .RADDR_COPIES(READ_COPIES)
  ) u_ram (
      .clk  (clk),
      .we   (wr_en),
      .waddr(wr_ptr),
      .wdata(wr_data),
      .re   ({READ_COPIES{rd_en}}),
      .raddr(rd_ptr),
      .rdata(rd_data)
  );

endmodule
