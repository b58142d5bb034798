// Legal bank traffic into the original and the mutated job banks, whose outputs must agree.
module gmd_job_banks_legal
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               start_bank,
    input logic [ENTRY_W-1:0] start_entry,
    input logic               start_discard,
    input logic               chan_done,
    input logic               input_bank,
    input logic               sc_issue,
    input logic               sc_issue_bank,
    input logic               retire,
    input logic               retire_bank,
    input logic               retire_last,
    input logic               retire_ill,
    input logic               retire_dropped,
    input logic               squash_set,
    input logic               discard_set,
    input logic               discard_bank,
    input logic               take,
    input logic               take_bank,
    input logic               release_valid,
    input logic               release_bank,
    input logic               release_retain,
    input logic [  BANKS-1:0] unretain,
    input logic               entry_retire,
    input logic [ENTRY_W-1:0] entry_retired
);

  logic                      gold_any_free;
  logic                      gold_free_bank;
  logic                      gold_ill_inc;
  logic        [ENTRY_W-1:0] gold_ill_entry;
  bank_state_e [  BANKS-1:0] gold_state;
  logic        [  BANKS-1:0] gold_squash;
  logic        [  BANKS-1:0] gold_retained;
  logic                      gate_any_free;
  logic                      gate_free_bank;
  logic                      gate_ill_inc;
  logic        [ENTRY_W-1:0] gate_ill_entry;
  bank_state_e [  BANKS-1:0] gate_state;
  logic        [  BANKS-1:0] gate_squash;
  logic        [  BANKS-1:0] gate_retained;

  // ORIGINAL AND MUTANT
  gold u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_bank    (start_bank),
      .start_entry   (start_entry),
      .start_discard (start_discard),
      .any_free      (gold_any_free),
      .free_bank     (gold_free_bank),
      .chan_done     (chan_done),
      .input_bank    (input_bank),
      .sc_issue      (sc_issue),
      .sc_issue_bank (sc_issue_bank),
      .retire        (retire),
      .retire_bank   (retire_bank),
      .retire_last   (retire_last),
      .retire_ill    (retire_ill),
      .retire_dropped(retire_dropped),
      .squash_set    (squash_set),
      .discard_set   (discard_set),
      .discard_bank  (discard_bank),
      .take          (take),
      .take_bank     (take_bank),
      .release_valid (release_valid),
      .release_bank  (release_bank),
      .release_retain(release_retain),
      .unretain      (unretain),
      .entry_retire  (entry_retire),
      .entry_retired (entry_retired),
      .ill_inc       (gold_ill_inc),
      .ill_entry     (gold_ill_entry),
      .state         (gold_state),
      .squash        (gold_squash),
      .retained      (gold_retained)
  );

  gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_bank    (start_bank),
      .start_entry   (start_entry),
      .start_discard (start_discard),
      .any_free      (gate_any_free),
      .free_bank     (gate_free_bank),
      .chan_done     (chan_done),
      .input_bank    (input_bank),
      .sc_issue      (sc_issue),
      .sc_issue_bank (sc_issue_bank),
      .retire        (retire),
      .retire_bank   (retire_bank),
      .retire_last   (retire_last),
      .retire_ill    (retire_ill),
      .retire_dropped(retire_dropped),
      .squash_set    (squash_set),
      .discard_set   (discard_set),
      .discard_bank  (discard_bank),
      .take          (take),
      .take_bank     (take_bank),
      .release_valid (release_valid),
      .release_bank  (release_bank),
      .release_retain(release_retain),
      .unretain      (unretain),
      .entry_retire  (entry_retire),
      .entry_retired (entry_retired),
      .ill_inc       (gate_ill_inc),
      .ill_entry     (gate_ill_entry),
      .state         (gate_state),
      .squash        (gate_squash),
      .retained      (gate_retained)
  );

  // RESET FIRST
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // RETIRE RULE
  // The state memory retires a subcarrier only into a filling bank, squashed or not, as the
  // bank proof shows for every position up to the retire event. Every other input stays free.
  always_comb begin
    if (rst_n && retire) assume (gold_state[retire_bank] == BANK_FILLING);
  end

  // OUTPUTS
  // ill_inc is compared outside reset only. A retire still held in the state memory can reach
  // the first cycle of a reset and count into an order entry, and every entry clears its count
  // when it is allocated again. The entry link has no reset, and ill_entry is read only with
  // ill_inc.
  always_comb begin
    if (reset_seen) begin
      if (rst_n) begin
        assert (gold_ill_inc == gate_ill_inc);
        if (gold_ill_inc) assert (gold_ill_entry == gate_ill_entry);
      end
      assert (gold_any_free == gate_any_free);
      assert (gold_free_bank == gate_free_bank);
      assert (gold_state == gate_state);
      assert (gold_squash == gate_squash);
      assert (gold_retained == gate_retained);
    end
  end

endmodule

// Port shells of gmd_job_banks, replaced by the flattened original and mutant before the proof
(* blackbox *)
module gold
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      start_bank,
    input  logic        [ENTRY_W-1:0] start_entry,
    input  logic                      start_discard,
    output logic                      any_free,
    output logic                      free_bank,
    input  logic                      chan_done,
    input  logic                      input_bank,
    input  logic                      sc_issue,
    input  logic                      sc_issue_bank,
    input  logic                      retire,
    input  logic                      retire_bank,
    input  logic                      retire_last,
    input  logic                      retire_ill,
    input  logic                      retire_dropped,
    input  logic                      squash_set,
    input  logic                      discard_set,
    input  logic                      discard_bank,
    input  logic                      take,
    input  logic                      take_bank,
    input  logic                      release_valid,
    input  logic                      release_bank,
    input  logic                      release_retain,
    input  logic        [  BANKS-1:0] unretain,
    input  logic                      entry_retire,
    input  logic        [ENTRY_W-1:0] entry_retired,
    output logic                      ill_inc,
    output logic        [ENTRY_W-1:0] ill_entry,
    output bank_state_e [  BANKS-1:0] state,
    output logic        [  BANKS-1:0] squash,
    output logic        [  BANKS-1:0] retained
);
endmodule

(* blackbox *)
module gate
  import gmd_pkg::*;
  import gmd_job_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      start_bank,
    input  logic        [ENTRY_W-1:0] start_entry,
    input  logic                      start_discard,
    output logic                      any_free,
    output logic                      free_bank,
    input  logic                      chan_done,
    input  logic                      input_bank,
    input  logic                      sc_issue,
    input  logic                      sc_issue_bank,
    input  logic                      retire,
    input  logic                      retire_bank,
    input  logic                      retire_last,
    input  logic                      retire_ill,
    input  logic                      retire_dropped,
    input  logic                      squash_set,
    input  logic                      discard_set,
    input  logic                      discard_bank,
    input  logic                      take,
    input  logic                      take_bank,
    input  logic                      release_valid,
    input  logic                      release_bank,
    input  logic                      release_retain,
    input  logic        [  BANKS-1:0] unretain,
    input  logic                      entry_retire,
    input  logic        [ENTRY_W-1:0] entry_retired,
    output logic                      ill_inc,
    output logic        [ENTRY_W-1:0] ill_entry,
    output bank_state_e [  BANKS-1:0] state,
    output logic        [  BANKS-1:0] squash,
    output logic        [  BANKS-1:0] retained
);
endmodule
