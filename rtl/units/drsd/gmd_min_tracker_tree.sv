// Pipelined minimum of the candidate metrics in one bit partition.
module gmd_min_tracker_tree
  import gmd_drsd_pkg::*;
(
    input  logic                    clk,
    input  logic    [MAX_CANDS-1:0] in_member,  // input cycle
    input  aug_metric_t [MAX_CANDS-1:0] in_metric,
    output logic                    out_found,  // 2 cycles later
    output aug_metric_t             out_min
);

  localparam int unsigned WIDTH_1 = (MAX_CANDS + 1) / 2;
  localparam int unsigned WIDTH_2 = (WIDTH_1 + 1) / 2;
  localparam int unsigned WIDTH_3 = (WIDTH_2 + 1) / 2;
  localparam int unsigned WIDTH_4 = (WIDTH_3 + 1) / 2;

  typedef struct packed {
    logic    found;
    aug_metric_t value;
  } node_t;

  function automatic node_t pick(input node_t a, input node_t b);
    if (!b.found) return a;
    if (!a.found) return b;
    return (b.value < a.value) ? b : a;
  endfunction

  // An odd node at the end of a level meets itself.
  function automatic int unsigned partner(input int unsigned k, input int unsigned width);
    return (2 * k + 1 < width) ? 2 * k + 1 : 2 * k;
  endfunction

  node_t leaf   [MAX_CANDS];
  node_t level_1[  WIDTH_1];
  node_t level_2[  WIDTH_2];
  node_t level_3[  WIDTH_3];
  node_t level_4[  WIDTH_4];
  node_t root;

  always_comb begin
    for (int k = 0; k < MAX_CANDS; k++) begin
      leaf[k].found = in_member[k];
      leaf[k].value = in_metric[k];
    end
  end

  // 18 TO 3
  always_comb begin
    for (int k = 0; k < WIDTH_1; k++) level_1[k] = pick(leaf[2*k], leaf[partner(k, MAX_CANDS)]);
    for (int k = 0; k < WIDTH_2; k++) level_2[k] = pick(level_1[2*k], level_1[partner(k, WIDTH_1)]);
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WIDTH_3; k++) begin
      level_3[k] <= pick(level_2[2*k], level_2[partner(k, WIDTH_2)]);
    end
  end

  // 3 TO 1
  always_comb begin
    for (int k = 0; k < WIDTH_4; k++) level_4[k] = pick(level_3[2*k], level_3[partner(k, WIDTH_3)]);
  end

  always_ff @(posedge clk) begin
    root <= pick(level_4[0], level_4[1]);
  end

  assign out_found = root.found;
  assign out_min   = root.value;

endmodule
