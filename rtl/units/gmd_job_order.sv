// Detection-order queue of started packets, held until their completion.
module gmd_job_order
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // START
    input  logic                alloc,
    input  desc_t               alloc_desc,
    input  logic                alloc_bank,
    input  logic                alloc_drain,
    input  logic                alloc_aborted,
    input  link_t               alloc_link,
    output logic  [ENTRY_W-1:0] alloc_entry,

    // HEAD OF THE DETECTION ORDER
    output logic                head_valid,
    output logic  [ENTRY_W-1:0] head_entry,
    output desc_t               head_desc,
    output logic                head_bank,
    output logic                head_drain,  // includes a mark made this cycle
    output link_t               head_link,  // after a release this cycle
    output link_t               head_link_kept,  // before it
    output logic                head_aborted_drain,  // a drain by an abort, this cycle included
    input  logic                take,

    // COMPLETION
    input  logic                retire,
    output logic [ ENTRY_W-1:0] retire_entry,
    output logic [PKT_ID_W-1:0] retire_id,
    output logic                retire_aborted,
    output logic                retire_drain,
    output logic                retire_retained,
    output logic                retire_prior_frame,
    output logic                retire_repass,
    output logic [SC_CNT_W-1:0] retire_ill,
    output logic [ LEVEL_W-1:0] started,

    // LOOKUP
    input  logic [PKT_ID_W-1:0] dup_id,
    output logic                dup_hit,
    input  logic [PKT_ID_W-1:0] find_id,
    output logic                waiting_hit,   // started, not yet taken
    output logic                taken_hit,     // taken, not yet completed
    output logic [ ENTRY_W-1:0] find_entry,
    output logic                find_aborted,
    output logic                find_drain,
    output logic                find_bank,
    output link_t               find_link,
    output logic                find_repass,

    // MARKS
    input  logic               mark_drain,    // entry find_entry becomes an aborted drain
    input  logic               mark_pre,      // entry pre_entry becomes an aborted drain
    input  logic [ENTRY_W-1:0] pre_entry,
    output logic               pre_aborted,
    output link_t              pre_link,
    input  logic               mark_aborted,  // entry det_entry is aborted in detection
    input  logic [ENTRY_W-1:0] det_entry,

    // ILL-CONDITIONED COUNT
    input logic               ill_inc,
    input logic [ENTRY_W-1:0] ill_entry,

    // PASS RESULTS AND RELEASES
    input logic                mark_retained,  // KEEP honoured at the bank release
    input logic [ ENTRY_W-1:0] retained_entry,
    input logic                mark_prior_frame,
    input logic [ ENTRY_W-1:0] prior_frame_entry,
    input logic [  CHAINS-1:0] release_mark  // waiting passes of these chains become drains
);

  typedef struct packed {
    desc_t               desc;
    logic                bank;
    logic                drain;
    logic                aborted;
    logic [SC_CNT_W-1:0] ill;
    link_t               link;
    logic                retained;
    logic                prior_frame;
  } entry_t;

  entry_t                  entries                         [CMPL_DEPTH];
  logic   [   ENTRY_W-1:0] rd_ptr;  // oldest not completed
  logic   [   ENTRY_W-1:0] take_ptr;  // oldest not taken
  logic   [   ENTRY_W-1:0] wr_ptr;
  logic   [   LEVEL_W-1:0] waiting;
  logic   [CMPL_DEPTH-1:0] is_started;
  logic   [CMPL_DEPTH-1:0] is_waiting;
  logic   [CMPL_DEPTH-1:0] is_released;

  // REGIONS
  always_comb begin
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      is_started[i] = (ENTRY_W'(i) - rd_ptr) < ENTRY_W'(started);
      is_waiting[i] = (ENTRY_W'(i) - take_ptr) < ENTRY_W'(waiting);
    end
    if (started == LEVEL_W'(CMPL_DEPTH)) is_started = '1;
    if (waiting == LEVEL_W'(CMPL_DEPTH)) is_waiting = '1;
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      is_released[i] = is_started[i] && is_waiting[i] && entries[i].link.member &&
          release_mark[entries[i].link.slot];
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr   <= '0;
      take_ptr <= '0;
      wr_ptr   <= '0;
      started  <= '0;
      waiting  <= '0;
    end else begin
      if (alloc) wr_ptr <= wr_ptr + 1'b1;
      if (take) take_ptr <= take_ptr + 1'b1;
      if (retire) rd_ptr <= rd_ptr + 1'b1;
      started <= started + LEVEL_W'(alloc) - LEVEL_W'(retire);
      waiting <= waiting + LEVEL_W'(alloc) - LEVEL_W'(take);
    end
  end

  assign alloc_entry = wr_ptr;

  // ENTRIES
  // Flags and counts are written for every entry each cycle, so one
  // always_ff owns the whole array and alloc overrides the others.
  always_ff @(posedge clk) begin
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      if (alloc && (wr_ptr == ENTRY_W'(i))) begin
        entries[i].desc    <= alloc_desc;
        entries[i].bank    <= alloc_bank;
        entries[i].drain   <= alloc_drain;
        entries[i].aborted <= alloc_aborted;
        entries[i].ill     <= '0;
        entries[i].link    <= alloc_link;
        entries[i].retained <= 1'b0;
        entries[i].prior_frame <= 1'b0;
      end else begin
        if ((mark_drain && (find_entry == ENTRY_W'(i))) || (mark_pre && (pre_entry == ENTRY_W'(i))))
        begin
          entries[i].drain   <= 1'b1;
          entries[i].aborted <= 1'b1;
        end
        if (is_released[i]) begin
          entries[i].drain       <= 1'b1;
          entries[i].link.member <= 1'b0;
        end
        if (mark_aborted && (det_entry == ENTRY_W'(i))) entries[i].aborted <= 1'b1;
        if (ill_inc && (ill_entry == ENTRY_W'(i))) entries[i].ill <= entries[i].ill + 1'b1;
        if (mark_retained && (retained_entry == ENTRY_W'(i))) entries[i].retained <= 1'b1;
        if (mark_prior_frame && (prior_frame_entry == ENTRY_W'(i))) entries[i].prior_frame <= 1'b1;
      end
    end
  end

  // HEAD
  assign head_valid     = (waiting != '0);
  assign head_entry     = take_ptr;
  assign head_desc      = entries[take_ptr].desc;
  assign head_bank      = entries[take_ptr].bank;
  assign head_aborted_drain = entries[take_ptr].drain || (mark_drain && (find_entry == take_ptr));
  assign head_drain     = head_aborted_drain || is_released[take_ptr];
  assign head_link_kept = entries[take_ptr].link;
  assign head_link.member = entries[take_ptr].link.member && !is_released[take_ptr];
  assign head_link.slot = entries[take_ptr].link.slot;

  // RETIRE
  assign retire_entry   = rd_ptr;
  assign retire_id      = entries[rd_ptr].desc.pkt_id;
  assign retire_aborted = entries[rd_ptr].aborted;
  assign retire_drain   = entries[rd_ptr].drain;
  assign retire_retained = entries[rd_ptr].retained;
  assign retire_prior_frame = entries[rd_ptr].prior_frame;
  assign retire_repass  = entries[rd_ptr].desc.repass;
  assign retire_ill     = entries[rd_ptr].ill;

  assign pre_aborted    = entries[pre_entry].aborted;
  assign pre_link       = entries[pre_entry].link;

  // LOOKUP
  always_comb begin
    dup_hit      = 1'b0;
    waiting_hit  = 1'b0;
    taken_hit    = 1'b0;
    find_entry   = '0;
    find_aborted = 1'b0;
    find_drain   = 1'b0;
    find_bank    = 1'b0;
    find_link    = '0;
    find_repass  = 1'b0;
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      if (is_started[i] && (entries[i].desc.pkt_id == dup_id)) dup_hit = 1'b1;
      if (is_started[i] && (entries[i].desc.pkt_id == find_id)) begin
        waiting_hit  = is_waiting[i];
        taken_hit    = !is_waiting[i];
        find_entry   = ENTRY_W'(i);
        find_aborted = entries[i].aborted;
        find_drain   = entries[i].drain;
        find_bank    = entries[i].bank;
        find_link    = entries[i].link;
        find_repass  = entries[i].desc.repass;
      end
    end
  end

endmodule
