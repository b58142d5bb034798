// Descriptor queue with packet ID lookup, ABORT.DET marks and chain releases.
module gmd_job_desc_queue
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                push,
    input  desc_t               push_desc,
    input  link_t               push_link,
    input  logic                pop,
    output desc_t               head_desc,
    output link_t               head_link,     // after a release this cycle
    output logic                head_mark,     // aborted, includes a mark made this cycle
    output logic                head_drain,    // aborted or released, this cycle included
    output logic                empty,
    output logic                full,
    output logic  [LEVEL_W-1:0] level,

    // LOOKUP
    input  logic [PKT_ID_W-1:0] dup_id,
    output logic                dup_hit,
    input  logic [PKT_ID_W-1:0] find_id,
    output logic                find_hit,
    output logic                find_marked,
    output link_t               find_link,
    output logic                find_repass,
    input  logic                mark,          // mark the slot that find_id hits

    // RELEASE
    input logic [CHAINS-1:0] release_mark      // queued passes of these chains become drains
);

  logic  [   ENTRY_W-1:0] rd_ptr;
  logic  [   ENTRY_W-1:0] wr_ptr;
  desc_t                  slots      [DESC_DEPTH];
  link_t                  slot_link  [DESC_DEPTH];
  logic  [DESC_DEPTH-1:0] slot_mark;
  logic  [DESC_DEPTH-1:0] slot_released;
  logic  [DESC_DEPTH-1:0] slot_valid;
  logic  [DESC_DEPTH-1:0] slot_find;
  logic  [DESC_DEPTH-1:0] slot_release;

  // OCCUPANCY
  always_comb begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      slot_valid[i] = (ENTRY_W'(i) - rd_ptr) < ENTRY_W'(level);
    end
    if (level == LEVEL_W'(DESC_DEPTH)) slot_valid = '1;
  end

  assign empty = (level == '0);
  assign full  = (level == LEVEL_W'(DESC_DEPTH));

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      level  <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) slots[wr_ptr] <= push_desc;
  end

  // CHAIN LINKS
  always_comb begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      slot_release[i] = slot_valid[i] && slot_link[i].member && release_mark[slot_link[i].slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DESC_DEPTH; i++) slot_link[i] <= '0;
    end else begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (push && (wr_ptr == ENTRY_W'(i))) slot_link[i] <= push_link;
        else if (slot_release[i]) slot_link[i].member <= 1'b0;
      end
    end
  end

  // MARKS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_mark <= '0;
    end else begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (push && (wr_ptr == ENTRY_W'(i))) slot_mark[i] <= 1'b0;
        else if (mark && slot_find[i]) slot_mark[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_released <= '0;
    end else begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (push && (wr_ptr == ENTRY_W'(i))) slot_released[i] <= 1'b0;
        else if (slot_release[i]) slot_released[i] <= 1'b1;
      end
    end
  end

  assign head_desc = slots[rd_ptr];
  assign head_mark = slot_mark[rd_ptr] || (mark && slot_find[rd_ptr]);
  assign head_drain = head_mark || slot_released[rd_ptr] || slot_release[rd_ptr];
  assign head_link.member = slot_link[rd_ptr].member && !slot_release[rd_ptr];
  assign head_link.slot = slot_link[rd_ptr].slot;

  // LOOKUP
  always_comb begin
    dup_hit = 1'b0;
    find_hit = 1'b0;
    find_marked = 1'b0;
    find_link = '0;
    find_repass = 1'b0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      slot_find[i] = slot_valid[i] && (slots[i].pkt_id == find_id);
      if (slot_valid[i] && (slots[i].pkt_id == dup_id)) dup_hit = 1'b1;
      if (slot_find[i]) begin
        find_hit = 1'b1;
        find_marked = slot_mark[i];
        find_link = slot_link[i];
        find_repass = slots[i].repass;
      end
    end
  end

endmodule
