// Counter-hypotheses of one soft stream of a pair rotation, one cycle from its per-axis orders.
module gmd_cand_pair_counter
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    localparam int unsigned LEVELS = 8,
    localparam int unsigned AXIS_BITS = 3,
    localparam int unsigned COUNTERS = 3
) (
    input  logic                       clk,
    input  logic                       in_enable,   // counter_hyp of the tag
    input  logic   [   QAM_W-1:0]      in_code,
    input  logic   [  LEVELS-1:0][2:0] in_order_i,  // grid index of each I rank
    input  logic   [  LEVELS-1:0][2:0] in_order_q,
    input  logic   [  LEVELS-1:0]      in_used_i,   // levels of the base set, by grid index
    input  logic   [  LEVELS-1:0]      in_used_q,
    output logic   [COUNTERS-1:0]      out_valid,   // packed from index 0
    output point_t [COUNTERS-1:0]      out_point
);

  localparam int unsigned SLOTS = 2 * AXIS_BITS;

  function automatic int unsigned axis_bits(input logic [QAM_W-1:0] code);
    return code == QAM_4 ? 1 : code == QAM_16 ? 2 : 3;
  endfunction

  // Slot j of the axis, MSB first, in bit j of the result
  function automatic logic [AXIS_BITS-1:0] slot_bits(input logic [2:0] grid,
                                                     input logic [QAM_W-1:0] code);
    logic [2:0] index;
    logic [2:0] label;
    index = grid - 3'((LEVELS - (1 << axis_bits(code))) / 2);
    label = index ^ (index >> 1);
    return code == QAM_4 ? {2'b00, label[0]} : code == QAM_16 ? {1'b0, label[0], label[1]}
        : {label[0], label[1], label[2]};
  endfunction

  function automatic logic signed [LEVEL_W-1:0] level_of(input logic [2:0] grid);
    return LEVEL_W'(2 * {1'b0, grid}) - LEVEL_W'(LEVELS - 1);
  endfunction

  logic [SLOTS-1:0] slot_valid;
  point_t [SLOTS-1:0] slot_point;
  logic [COUNTERS-1:0] kept;
  point_t [COUNTERS-1:0] kept_point;

  // FIRST POINT OPPOSING EACH CONSTANT SLOT
  // The first level in distance order whose slot differs, with the nearest level of the other
  // axis, is the first point of the ranking that opposes the slot. No two slots name the same
  // point, so none is removed: the levels in distance order grow as an interval, each new level
  // differs from its neighbour in one label bit, and a point opposing an I slot keeps the nearest
  // Q level, which a point opposing a Q slot does not.
  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [LEVELS-1:0][2:0] order;
      logic [LEVELS-1:0] used;
      logic [AXIS_BITS-1:0] all_ones;
      logic [AXIS_BITS-1:0] any_one;
      order    = axis == 0 ? in_order_i : in_order_q;
      used     = axis == 0 ? in_used_i : in_used_q;
      all_ones = '1;
      any_one  = '0;
      for (int a = 0; a < LEVELS; a++) begin
        if (used[a]) begin
          all_ones = all_ones & slot_bits(3'(a), in_code);
          any_one  = any_one | slot_bits(3'(a), in_code);
        end
      end
      for (int j = 0; j < AXIS_BITS; j++) begin
        logic [2:0] first;
        // Ranks past the constellation's levels never win, because a level of the constellation
        // opposes every constant slot at a lower rank.
        first = '0;
        for (int p = LEVELS - 1; p >= 0; p--) begin
          logic [AXIS_BITS-1:0] bits;
          bits = slot_bits(order[p], in_code);
          if (bits[j] != all_ones[j]) first = order[p];
        end
        slot_valid[axis*AXIS_BITS+j] = in_enable && j < axis_bits(in_code) &&
            all_ones[j] == any_one[j];
        if (axis == 0) begin
          slot_point[axis*AXIS_BITS+j].i = level_of(first);
          slot_point[axis*AXIS_BITS+j].q = level_of(in_order_q[0]);
        end else begin
          slot_point[axis*AXIS_BITS+j].i = level_of(in_order_i[0]);
          slot_point[axis*AXIS_BITS+j].q = level_of(first);
        end
      end
    end

    // PACKING
    kept       = '0;
    kept_point = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic placed;
      placed = 1'b0;
      for (int k = 0; k < COUNTERS; k++) begin
        if (slot_valid[slot] && !placed && !kept[k]) begin
          kept[k]       = 1'b1;
          kept_point[k] = slot_point[slot];
          placed        = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    out_valid <= kept;
    out_point <= kept_point;
  end

endmodule
