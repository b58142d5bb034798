// Retained chain slots: chain rules at the push, pass counts, releases and closing.
module gmd_job_chains
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PUSH
    input  desc_t              push_desc,    // staging registers, judged every cycle
    output logic               chain_err,    // a chain rule refuses push_desc
    output desc_t              shaped_desc,  // a repass takes its chain's shape
    output link_t              push_link,
    input  logic               push,         // push_desc enters the descriptor queue

    // FIRST PASS START
    input  logic                    start,
    input  link_t                   start_link,
    input  logic                    start_bank,
    output logic       [CHAINS-1:0] slot_bank,

    // DETECTION
    input  logic              take,
    input  logic              take_drain,
    input  link_t             take_link,
    input  logic              drained_end,       // a drain without KEEP of a chain is taken
    input  logic [SLOT_W-1:0] drained_end_slot,
    input  logic              release_valid,
    input  logic              release_bank,
    input  logic              release_keep,      // KEEP of the pass that ran in release_bank
    output logic              release_retain,

    // RELEASES
    input  logic                release_cmd,
    input  logic [PKT_ID_W-1:0] release_id,
    output logic                release_hit,
    output logic                release_miss,
    input  logic                abort_release,  // an abort acted on a first pass not yet taken
    input  logic [  SLOT_W-1:0] abort_slot,
    output logic [  CHAINS-1:0] release_mark,   // queued passes of the chain become drains
    output logic [  CHAINS-1:0] close,

    // BANKS
    input  bank_state_e [BANKS-1:0] bank_state,
    input  logic        [BANKS-1:0] bank_retained,
    output logic        [BANKS-1:0] unretain,
    output logic                    discard,
    output logic                    discard_bank,

    output logic [APB_DATA_W-1:0] chains_reg
);

  typedef struct packed {
    logic                              open;
    logic                              released;
    logic                              end_queued;
    logic                              started;
    logic                              bank;
    logic [PKT_ID_W-1:0]               name;
    mode_e                             mode;
    logic                              pair;
    logic [STREAM_CNT_W-1:0]           num_streams;
    logic [STREAM_CNT_W-1:0]           num_rx;
    logic [MAX_STREAMS-1:0][QAM_W-1:0] qam;
    logic [SC_CNT_W-1:0]               num_sc;
    logic [QUEUED_W-1:0]               queued;
    logic [RUNNING_W-1:0]              running;
  } slot_t;

  slot_t                      slots        [CHAINS];
  logic                       name_hit;
  logic                       source_found;
  logic        [  SLOT_W-1:0] source_slot;
  logic        [  SLOT_W-1:0] new_slot;
  logic                       both_open;
  logic                       way_out;  // a chain has its end queued or is released
  logic        [  SLOT_W-1:0] release_slot;
  logic        [  CHAINS-1:0] release_now;
  logic        [  CHAINS-1:0] released_any;
  logic        [  CHAINS-1:0] bank_hit;
  logic        [  CHAINS-1:0] joined;
  logic        [  CHAINS-1:0] taken;
  logic        [  CHAINS-1:0] run;
  logic [CHAINS-1:0][RUNNING_W-1:0] running_next;

  // CHAIN RULES
  always_comb begin
    name_hit     = 1'b0;
    source_found = 1'b0;
    source_slot  = '0;
    both_open    = 1'b1;
    way_out      = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      if (slots[c].open && (slots[c].name == push_desc.pkt_id)) name_hit = 1'b1;
      if (slots[c].open && (slots[c].name == push_desc.source_id)) begin
        source_found = 1'b1;
        source_slot  = SLOT_W'(c);
      end
      if (!slots[c].open) both_open = 1'b0;
      if (slots[c].open && (slots[c].end_queued || slots[c].released)) way_out = 1'b1;
    end
    new_slot = slots[0].open ? 1'b1 : 1'b0;

    chain_err = name_hit;
    if (push_desc.repass) begin
      if (!source_found || slots[source_slot].released || slots[source_slot].end_queued)
        chain_err = 1'b1;
    end else if (both_open && (push_desc.keep || !way_out)) begin
      chain_err = 1'b1;
    end

    shaped_desc = push_desc;
    if (push_desc.repass) begin
      shaped_desc.mode        = slots[source_slot].mode;
      shaped_desc.pair        = slots[source_slot].pair;
      shaped_desc.num_streams = slots[source_slot].num_streams;
      shaped_desc.num_rx      = slots[source_slot].num_rx;
      shaped_desc.qam         = slots[source_slot].qam;
      shaped_desc.num_sc      = slots[source_slot].num_sc;
    end

    push_link.member = push_desc.repass || push_desc.keep;
    push_link.slot   = push_desc.repass ? source_slot : new_slot;
  end

  // RELEASES
  // A drained end is the last pass of its chain, so its release has no queued pass to mark.
  // Leaving it out of release_mark also keeps the take out of the head's drain flag.
  always_comb begin
    release_hit  = 1'b0;
    release_slot = '0;
    for (int c = 0; c < CHAINS; c++) begin
      if (slots[c].open && !slots[c].released && (slots[c].name == release_id)) begin
        release_hit  = release_cmd;
        release_slot = SLOT_W'(c);
      end
    end
    release_miss = release_cmd && !release_hit;
  end

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      release_mark[c] = slots[c].open && !slots[c].released &&
          ((release_hit && (release_slot == SLOT_W'(c))) ||
           (abort_release && (abort_slot == SLOT_W'(c))));
      release_now[c] = release_mark[c] || (slots[c].open && !slots[c].released &&
          drained_end && (drained_end_slot == SLOT_W'(c)));
      released_any[c] = slots[c].released || release_now[c];
      bank_hit[c] = release_valid && slots[c].open && slots[c].started &&
          (slots[c].bank == release_bank);
      joined[c] = push && push_link.member && (push_link.slot == SLOT_W'(c));
      taken[c] = take && take_link.member && (take_link.slot == SLOT_W'(c));
      run[c] = taken[c] && !take_drain;
      running_next[c] = slots[c].running + RUNNING_W'(run[c]) - RUNNING_W'(bank_hit[c]);
      close[c] = slots[c].open && ((released_any[c] && (running_next[c] == '0)) ||
                                   (bank_hit[c] && !release_keep));
    end
  end

  assign release_retain = release_keep && |(bank_hit & ~released_any);

  // BANKS
  // A RELEASE of a chain whose first pass still waits in its bank discards the bank as
  // ABORT.DET would. Aborts that release a chain act on the bank themselves.
  always_comb begin
    unretain = '0;
    for (int c = 0; c < CHAINS; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (close[c] && slots[c].started && (slots[c].bank == b[0]) && bank_retained[b])
          unretain[b] = 1'b1;
      end
    end
    discard_bank = slots[release_slot].bank;
    discard = release_hit && slots[release_slot].started &&
        ((bank_state[discard_bank] == BANK_FILLING) ||
         ((bank_state[discard_bank] == BANK_READY) && !bank_retained[discard_bank]));
  end

  // SLOTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHAINS; c++) begin
        slots[c].open       <= 1'b0;
        slots[c].released   <= 1'b0;
        slots[c].end_queued <= 1'b0;
        slots[c].started    <= 1'b0;
        slots[c].bank       <= 1'b0;
        slots[c].name       <= '0;
        slots[c].queued     <= '0;
        slots[c].running    <= '0;
      end
    end else begin
      for (int c = 0; c < CHAINS; c++) begin
        if (!slots[c].open) begin
          if (joined[c] && !push_desc.repass) begin
            slots[c].open        <= 1'b1;
            slots[c].released    <= 1'b0;
            slots[c].end_queued  <= 1'b0;
            slots[c].started     <= 1'b0;
            slots[c].bank        <= 1'b0;
            slots[c].name        <= push_desc.pkt_id;
            slots[c].mode        <= push_desc.mode;
            slots[c].pair        <= push_desc.pair;
            slots[c].num_streams <= push_desc.num_streams;
            slots[c].num_rx      <= push_desc.num_rx;
            slots[c].qam         <= push_desc.qam;
            slots[c].num_sc      <= push_desc.num_sc;
            slots[c].queued      <= QUEUED_W'(1);
            slots[c].running     <= '0;
          end
        end else if (close[c]) begin
          slots[c].open       <= 1'b0;
          slots[c].released   <= 1'b0;
          slots[c].end_queued <= 1'b0;
          slots[c].started    <= 1'b0;
          slots[c].queued     <= '0;
          slots[c].running    <= '0;
        end else begin
          if (release_now[c]) begin
            slots[c].released <= 1'b1;
            slots[c].queued   <= '0;
          end else begin
            slots[c].queued <= slots[c].queued + QUEUED_W'(joined[c]) - QUEUED_W'(taken[c]);
          end
          if (joined[c] && !push_desc.keep) slots[c].end_queued <= 1'b1;
          if (start && start_link.member && (start_link.slot == SLOT_W'(c))) begin
            slots[c].started <= 1'b1;
            slots[c].bank    <= start_bank;
          end
          slots[c].running <= running_next[c];
        end
      end
    end
  end

  // READOUT
  always_comb begin
    chains_reg = '0;
    for (int c = 0; c < CHAINS; c++) begin
      slot_bank[c] = slots[c].bank;
      chains_reg[16*c+:8] = slots[c].name;
      chains_reg[16*c+8]  = slots[c].open;
      chains_reg[16*c+9]  = slots[c].released;
      chains_reg[16*c+10] = slots[c].end_queued;
      chains_reg[16*c+11] = slots[c].bank;
      chains_reg[16*c+12] = slots[c].started;
    end
  end

endmodule
