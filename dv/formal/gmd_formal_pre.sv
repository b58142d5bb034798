// Preprocessing stand-in: each subcarrier's two state words, in order, after any delay.
module gmd_formal_pre
  import gmd_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               go,  // free, lets the oldest subcarrier write its next word
    input  logic               ill,  // free, the flag comes from the arithmetic
    output logic               overflow,
           gmd_row_if.dst      rows,
           gmd_state_wr_if.src state_wr
);

  localparam int unsigned PTR_W = $clog2(SLOTS);

  typedef struct packed {
    logic            bank;
    logic [SC_W-1:0] sc;
    logic            last;
  } sc_tag_t;

  logic    [SLOTS-1:0] busy;
  sc_tag_t             slot_tag[SLOTS];
  logic    [PTR_W-1:0] head;
  logic    [PTR_W-1:0] tail;
  logic                word;  // next word of the head subcarrier
  logic                push;
  logic                write;
  logic                pop;

  // A subcarrier is queued once its last row has left ingest.
  assign push = rows.valid && rows.last_row;
  assign write = busy[head] && go;
  assign pop = write && word;
  assign overflow = push && busy[tail] && !(pop && head == tail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      head <= '0;
      tail <= '0;
      word <= 1'b0;
    end else begin
      if (write) word <= !word;
      if (pop) begin
        busy[head] <= 1'b0;
        head <= head + 1'b1;
      end
      if (push) begin
        busy[tail] <= 1'b1;
        tail <= tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) slot_tag[tail] <= '{bank: rows.tag.bank, sc: rows.tag.sc, last: rows.tag.last};
  end

  // WRITES
  assign state_wr.valid = write;
  assign state_wr.bank = slot_tag[head].bank;
  assign state_wr.sc = slot_tag[head].sc;
  assign state_wr.word = word;
  assign state_wr.data = '0;
  assign state_wr.last_sc = slot_tag[head].last;
  assign state_wr.ill = ill;

endmodule
