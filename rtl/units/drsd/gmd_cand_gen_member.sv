// Membership of the 16 nearest 64-QAM points, decided on the staircase of per-axis ranks.
module gmd_cand_gen_member #(
    parameter int unsigned W_W = 31,
    localparam int unsigned LEVELS = 8
) (
    input  logic                          clk,
    input  logic [LEVELS-1:0][       2:0] in_order_i,  // level of each I rank
    input  logic [LEVELS-1:0][   W_W-1:0] in_w_i,      // signed weight by I level
    input  logic [LEVELS-1:0][       2:0] in_order_q,
    input  logic [LEVELS-1:0][   W_W-1:0] in_w_q,
    output logic [LEVELS-1:0][LEVELS-1:0] out_member   // [I rank][Q rank], three stages later
);

  localparam int unsigned CUT = 16;
  localparam int unsigned SUM_W = W_W + 1;
  localparam int unsigned COUNT_W = 6;

  // The 16 nearest form a staircase in the rank grid, so only cells with (p + 1)(q + 1) <= 16
  // can be members, 34 of the 64.
  function automatic logic in_stair(input int p, input int q);
    return (p + 1) * (q + 1) <= CUT;
  endfunction

  logic signed [  SUM_W-1:0] sum_q   [LEVELS][LEVELS];
  logic                      before_q[LEVELS][LEVELS] [LEVELS][LEVELS];
  logic        [COUNT_W-1:0] count   [LEVELS][LEVELS];

  // CELL WEIGHTS
  // A cell's d^2 is z_I^2 + z_Q^2 plus g times the sum of its two level weights, so the sums
  // order the cells as d^2 does.
  always_ff @(posedge clk) begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        if (in_stair(p, q)) begin
          sum_q[p][q] <= SUM_W'(signed'(in_w_i[in_order_i[p]])) + SUM_W'(signed'(in_w_q[in_order_q[q]]));
        end else begin
          sum_q[p][q] <= '0;
        end
      end
    end
  end

  // CROSS COMPARISONS
  // Only cells that neither dominate each other need a comparison. For A = (p, q) and
  // B = (p2, q2) with p < p2 and q > q2, A comes first on equal distance, because its I
  // offset is not larger and a tie there leaves the lower point index with A.
  always_ff @(posedge clk) begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        for (int p2 = 0; p2 < LEVELS; p2++) begin
          for (int q2 = 0; q2 < LEVELS; q2++) begin
            if (in_stair(p, q) && in_stair(p2, q2) && p < p2 && q > q2) begin
              before_q[p][q][p2][q2] <= sum_q[p][q] <= sum_q[p2][q2];
            end else begin
              before_q[p][q][p2][q2] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // PRECEDING CELLS
  always_comb begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        count[p][q] = COUNT_W'((p + 1) * (q + 1) - 1);
        for (int p2 = 0; p2 < LEVELS; p2++) begin
          for (int q2 = 0; q2 < LEVELS; q2++) begin
            if (in_stair(p2, q2) && p2 < p && q2 > q && before_q[p2][q2][p][q]) begin
              count[p][q] = count[p][q] + 1'b1;
            end
            if (in_stair(p2, q2) && p2 > p && q2 < q && !before_q[p][q][p2][q2]) begin
              count[p][q] = count[p][q] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LEVELS; p++) begin
      for (int q = 0; q < LEVELS; q++) begin
        out_member[p][q] <= in_stair(p, q) && count[p][q] < COUNT_W'(CUT);
      end
    end
  end

endmodule
