// Bank states, in-flight subcarrier counts and write squashing.
module gmd_job_banks
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // START
    input  logic               start,
    input  logic               start_bank,
    input  logic [ENTRY_W-1:0] start_entry,
    input  logic               start_discard,  // packet already aborted by ABORT.DET
    output logic               any_free,
    output logic               free_bank,

    // PREPROCESSING PROGRESS
    input logic chan_done,
    input logic input_bank,
    input logic sc_issue,
    input logic sc_issue_bank,
    input logic retire,
    input logic retire_bank,
    input logic retire_last,
    input logic retire_ill,
    input logic retire_dropped,

    // ABORTS
    input logic squash_set,   // ABORT.PRE on input_bank
    input logic discard_set,  // ABORT.DET before detection
    input logic discard_bank,

    // DETECTION
    input logic take,           // a packet that is not a drain
    input logic take_bank,
    input logic release_valid,
    input logic release_bank,
    input logic release_retain,  // the pass had KEEP and its chain stays open

    // CHAINS
    input logic [BANKS-1:0] unretain,  // a closing chain frees its retained bank

    // ENTRY LINK
    input  logic               entry_retire,
    input  logic [ENTRY_W-1:0] entry_retired,
    output logic               ill_inc,
    output logic [ENTRY_W-1:0] ill_entry,

    output bank_state_e [BANKS-1:0] state,
    output logic        [BANKS-1:0] squash,
    output logic        [BANKS-1:0] retained  // with state ready
);

  // A subcarrier that ingest emitted just before an ABORT.PRE can still issue some cycles
  // later, after the packet's last beat and with nothing counted in flight. We hold the
  // squash for two subcarrier periods so that such a late issue is counted before the bank
  // can go free.
  localparam int unsigned SQUASH_HOLD = 2 * SC_PERIOD;
  localparam int unsigned HOLD_W = $clog2(SQUASH_HOLD + 1);

  logic [  HOLD_W-1:0] squash_age  [BANKS];
  logic [SC_CNT_W-1:0] inflight    [BANKS];
  logic [   BANKS-1:0] input_done;
  logic [   BANKS-1:0] discard;
  logic [   BANKS-1:0] linked;
  logic [ ENTRY_W-1:0] linked_entry[BANKS];

  assign any_free  = (state[0] == BANK_FREE) || (state[1] == BANK_FREE);
  assign free_bank = (state[0] != BANK_FREE);

  // STATE PER BANK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        state[b]      <= BANK_FREE;
        squash[b]     <= 1'b0;
        discard[b]    <= 1'b0;
        input_done[b] <= 1'b0;
        inflight[b]   <= '0;
        squash_age[b] <= '0;
        linked[b]     <= 1'b0;
        retained[b]   <= 1'b0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic issue_here;
        logic retire_here;
        logic discard_now;
        issue_here  = sc_issue && (sc_issue_bank == b[0]);
        retire_here = retire && (retire_bank == b[0]);
        discard_now = discard[b] || (discard_set && (discard_bank == b[0]));

        inflight[b] <= inflight[b] + SC_CNT_W'(issue_here) - SC_CNT_W'(retire_here);
        if (discard_set && (discard_bank == b[0])) discard[b] <= 1'b1;
        if (squash_set && (input_bank == b[0])) begin
          squash[b]     <= 1'b1;
          squash_age[b] <= '0;
        end else if (squash[b] && (squash_age[b] != HOLD_W'(SQUASH_HOLD))) begin
          squash_age[b] <= squash_age[b] + 1'b1;
        end
        if (chan_done && (input_bank == b[0])) input_done[b] <= 1'b1;
        // A drain can complete while its bank still fills, so the link ends with the entry.
        if (entry_retire && (linked_entry[b] == entry_retired)) linked[b] <= 1'b0;

        unique case (state[b])
          BANK_FREE: begin
            if (start && (start_bank == b[0])) begin
              state[b]      <= BANK_FILLING;
              discard[b]    <= start_discard;
              squash[b]     <= 1'b0;
              input_done[b] <= 1'b0;
              linked[b]     <= 1'b1;
            end
          end
          BANK_FILLING: begin
            if (squash[b]) begin
              if (input_done[b] && (inflight[b] == '0) && !issue_here &&
                  (squash_age[b] == HOLD_W'(SQUASH_HOLD))) begin
                state[b]  <= BANK_FREE;
                squash[b] <= 1'b0;
                linked[b] <= 1'b0;
              end
            end else if (retire_here && retire_last && !retire_dropped) begin
              state[b]  <= discard_now ? BANK_FREE : BANK_READY;
              linked[b] <= 1'b0;
            end
          end
          BANK_READY: begin
            if (retained[b] && unretain[b]) begin
              state[b]    <= BANK_FREE;
              retained[b] <= 1'b0;
            end else if (discard_now && !retained[b]) begin
              state[b] <= BANK_FREE;
            end else if (take && (take_bank == b[0])) begin
              state[b]    <= BANK_DRAINING;
              retained[b] <= 1'b0;
            end
          end
          BANK_DRAINING: begin
            if (release_valid && (release_bank == b[0])) begin
              state[b]    <= release_retain ? BANK_READY : BANK_FREE;
              retained[b] <= release_retain;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (start && (start_bank == b[0]) && (state[b] == BANK_FREE)) linked_entry[b] <= start_entry;
    end
  end

  // ILL-CONDITIONED SUBCARRIERS
  assign ill_inc   = retire && retire_ill && !retire_dropped && linked[retire_bank];
  assign ill_entry = linked_entry[retire_bank];

endmodule
