// Pipelined sorting network returning the ascending order of its keys.
module gmd_sort_net #(
    parameter int unsigned N     = 8,
    parameter int unsigned KEY_W = 32,
    parameter int unsigned IDX_W = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [N-1:0][KEY_W-1:0] in_key,
    output logic                    out_valid,
    output logic [N-1:0][IDX_W-1:0] out_index   // entry 0 holds the smallest key
);

  // The index sits below the key, so equal keys keep their input order.
  typedef logic [KEY_W+IDX_W-1:0] item_t;

  item_t [N:0][N-1:0] rank;
  logic  [N:0]        rank_valid;

  for (genvar i = 0; i < N; i++) begin : g_load
    assign rank[0][i] = {in_key[i], IDX_W'(i)};
  end

  assign rank_valid[0] = in_valid;

  // ODD-EVEN TRANSPOSITION RANKS
  for (genvar r = 0; r < N; r++) begin : g_rank
    for (genvar i = 0; i < N; i++) begin : g_lane
      if (i % 2 == r % 2 && i + 1 < N) begin : g_low
        always_ff @(posedge clk) begin
          rank[r+1][i] <= (rank[r][i+1] < rank[r][i]) ? rank[r][i+1] : rank[r][i];
        end
      end else if (i % 2 != r % 2 && i > 0) begin : g_high
        always_ff @(posedge clk) begin
          rank[r+1][i] <= (rank[r][i] < rank[r][i-1]) ? rank[r][i-1] : rank[r][i];
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          rank[r+1][i] <= rank[r][i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) rank_valid[r+1] <= 1'b0;
      else rank_valid[r+1] <= rank_valid[r];
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign out_index[i] = rank[N][i][IDX_W-1:0];
  end

  assign out_valid = rank_valid[N];

endmodule
