// One-port synchronous RAM wrapper for the state banks.
module gmd_ram_1p #(
    parameter int unsigned WIDTH = 1280,
    parameter int unsigned DEPTH = 2048
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         wdata,
    output logic [WIDTH-1:0]         rdata
);

  // BEHAVIOURAL MODEL
  // Stands in for the one-port macro: read data is registered, a write leaves rdata unchanged.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
