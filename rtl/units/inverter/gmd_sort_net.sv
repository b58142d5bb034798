// Odd-even transposition sort of N keys, two ranks per cycle on one register set.
module gmd_sort_net #(
    parameter int unsigned N     = 8,
    parameter int unsigned KEY_W = 32,
    parameter int unsigned IDX_W = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,   // at least PASSES cycles apart
    input  logic [N-1:0][KEY_W-1:0] in_key,
    output logic                    out_valid,  // PASSES cycles after in_valid
    output logic [N-1:0][IDX_W-1:0] out_index   // entry 0 holds the smallest key
);

  localparam int unsigned PASSES = (N + 1) / 2;

  // The index sits below the key, so equal keys keep their input order.
  typedef logic [KEY_W+IDX_W-1:0] item_t;
  typedef item_t [N-1:0] items_t;

  function automatic items_t rank(input items_t items, input int unsigned parity);
    items_t result;
    result = items;
    for (int unsigned i = parity; i + 1 < N; i += 2) begin
      if (items[i+1] < items[i]) begin
        result[i]   = items[i+1];
        result[i+1] = items[i];
      end
    end
    return result;
  endfunction

  // LOAD
  items_t loaded;

  for (genvar i = 0; i < N; i++) begin : g_load
    assign loaded[i] = {in_key[i], IDX_W'(i)};
  end

  // RANKS
  // A sorted set passes through further ranks unchanged, so the ranks run on every cycle.
  items_t items;
  items_t start;

  assign start = in_valid ? loaded : items;

  always_ff @(posedge clk) begin
    items <= rank(rank(start, 0), 1);
  end

  logic [PASSES:1] pass_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_valid <= '0;
    else pass_valid <= PASSES'({pass_valid, in_valid});
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign out_index[i] = items[i][IDX_W-1:0];
  end

  assign out_valid = pass_valid[PASSES];

endmodule
