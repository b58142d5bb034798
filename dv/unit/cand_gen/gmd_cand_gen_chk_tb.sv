// Drives one rotation's candidate list straight into gmd_cand_gen_chk, legal or broken by +CASE.
module gmd_cand_gen_chk_tb;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  localparam int unsigned LATENCY = 8;
  localparam int unsigned PAIR_LATENCY = CAND_PAIR_LATENCY;
  localparam int unsigned DELAY = PAIR_LATENCY + PAIR_SLICES;
  localparam int unsigned PAIR_SLOTS = PAIR_SLICES * MAX_CANDS;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         in_valid = 1'b0;
  rot_t                         in_rot = '0;
  vec_tag_t                     in_tag = '0;
  logic [DELAY-1:0]             valid_delay = '0;
  rot_t                         rot_delay [DELAY];
  vec_tag_t                     tag_delay [DELAY];
  logic [MAX_CANDS-1:0]         cand_valid = '0;
  point_t [MAX_CANDS-1:0]       cand = '0;
  int                           case_id;

  // Pair cases
  logic                         pair_case = 1'b0;
  int                           pair_skew = 0;  // cycles early (-) or late (+)
  int                           pair_count = 0;
  point_t                       pair_b [PAIR_SLOTS] = '{default: '0};
  point_t                       pair_a [PAIR_SLOTS] = '{default: '0};

  logic                         out_valid;
  rot_t                         out_rot;
  vec_tag_t                     out_tag;
  logic [SLICE_W-1:0]           out_slice;
  logic                         out_last_slice;
  logic [MAX_CANDS-1:0]         out_cand_valid;
  point_t [MAX_CANDS-1:0]       out_cand;
  point_t [MAX_CANDS-1:0]       out_cand2;

  always #5 clk = ~clk;

  // FIXED-LATENCY PASS-THROUGH
  always_ff @(posedge clk) begin
    valid_delay <= {valid_delay[DELAY-2:0], in_valid};
    rot_delay[0] <= in_rot;
    tag_delay[0] <= in_tag;
    for (int i = 1; i < DELAY; i++) begin
      rot_delay[i] <= rot_delay[i-1];
      tag_delay[i] <= tag_delay[i-1];
    end
  end

  gmd_cand_gen_chk #(.LATENCY(LATENCY)) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_rot        (in_rot),
      .in_tag        (in_tag),
      .out_valid     (out_valid),
      .out_rot       (out_rot),
      .out_tag       (out_tag),
      .out_cand_valid(out_cand_valid),
      .out_cand      (out_cand),
      .out_slice     (out_slice),
      .out_last_slice(out_last_slice),
      .out_cand2     (out_cand2)
  );

  // OUTPUT
  // A pair rotation leaves as slices 0 to 3 from PAIR_LATENCY on, each with 18 entries of the list.
  always_comb begin
    out_valid      = valid_delay[LATENCY-1];
    out_rot        = rot_delay[LATENCY-1];
    out_tag        = tag_delay[LATENCY-1];
    out_slice      = '0;
    out_last_slice = 1'b1;
    out_cand_valid = cand_valid;
    out_cand       = cand;
    out_cand2      = '0;
    if (pair_case) begin
      out_valid = 1'b0;
      for (int slice = 0; slice < PAIR_SLICES; slice++) begin
        int tap;
        tap = PAIR_LATENCY - 1 + pair_skew + slice;
        if (valid_delay[tap]) begin
          out_valid      = 1'b1;
          out_rot        = rot_delay[tap];
          out_tag        = tag_delay[tap];
          out_slice      = SLICE_W'(slice);
          out_last_slice = slice == PAIR_SLICES - 1;
          for (int k = 0; k < MAX_CANDS; k++) begin
            out_cand_valid[k] = MAX_CANDS * slice + k < pair_count;
            out_cand[k]       = pair_b[MAX_CANDS*slice+k];
            out_cand2[k]      = pair_a[MAX_CANDS*slice+k];
          end
        end
      end
    end
  end

  // LISTS
  function automatic point_t at(int index_i, int index_q, int top = 7);
    point_t point;
    point.i = LEVEL_W'(2 * index_i - top);
    point.q = LEVEL_W'(2 * index_q - top);
    return point;
  endfunction

  // Soft estimate beyond the right edge: I levels 7 and 5 with every Q level, and the first
  // points whose I label MSB and middle bit differ
  task automatic right_edge();
    for (int s = 0; s < 16; s++) cand[s] = at(7 - s / 8, s % 8);
    cand[16] = at(5, 0);
    cand[17] = at(3, 0);
    cand_valid = '1;
  endtask

  // Rows of 5, 5, 3 and 3 cells on I levels 0 to 3, which share only the I label MSB
  task automatic staircase();
    int s = 0;
    for (int i = 0; i < 4; i++) begin
      for (int q = 0; q < (i < 2 ? 5 : 3); q++) begin
        cand[s] = at(i, q);
        s++;
      end
    end
    cand[16] = at(4, 0);
    cand_valid = 18'h1ffff;
  endtask

  task automatic small_set(logic [QAM_W-1:0] code);
    int bits = (code == QAM_4) ? 1 : 2;
    int top = (1 << bits) - 1;
    in_rot.layer_qam[LAYERS-1] = code;
    for (int n = 0; n < (1 << (2 * bits)); n++) cand[n] = at(n >> bits, n & top, top);
    cand_valid = MAX_CANDS'((1 << (1 << (2 * bits))) - 1);
  endtask

  // Every QPSK pair
  task automatic qpsk_pairs();
    pair_case = 1'b1;
    in_tag.pair = 1'b1;
    in_rot.layer_qam[LAYERS-1] = QAM_4;
    in_rot.layer_qam[LAYERS-2] = QAM_4;
    for (int n = 0; n < 16; n++) begin
      pair_b[n] = at(n / 8, (n / 4) % 2, 1);
      pair_a[n] = at((n / 2) % 2, n % 2, 1);
    end
    pair_count = 16;
  endtask

  // 16-QAM b at the right edge, its I levels 3 and 1 sharing the I MSB, with every QPSK point of
  // a, then the pair of the first point of b whose I MSB differs
  task automatic edge_pairs();
    pair_case = 1'b1;
    in_tag.pair = 1'b1;
    in_rot.layer_qam[LAYERS-1] = QAM_16;
    in_rot.layer_qam[LAYERS-2] = QAM_4;
    for (int n = 0; n < 32; n++) begin
      pair_b[n] = at(3 - n / 16, (n / 4) % 4, 3);
      pair_a[n] = at((n / 2) % 2, n % 2, 1);
    end
    pair_b[32] = at(1, 3, 3);
    pair_a[32] = at(1, 1, 1);
    pair_count = 33;
  endtask

  initial begin
    if (!$value$plusargs("CASE=%d", case_id)) case_id = 0;
    in_rot.layer_qam[LAYERS-1] = QAM_64;
    in_tag.counter_hyp = 1'b1;
    case (case_id)
      0: right_edge();
      1: staircase();
      2: small_set(QAM_4);
      3: small_set(QAM_16);
      4: begin
        right_edge();
        cand[17] = cand[16];
      end
      5: begin
        right_edge();
        cand[16] = at(6, 3);
      end
      6: begin
        right_edge();
        cand_valid = 18'h0ffff;
      end
      7: begin
        right_edge();
        cand[5] = cand[4];
      end
      8: begin
        staircase();
        cand[16] = at(3, 4);
      end
      9: begin
        small_set(QAM_4);
        {cand[0], cand[1]} = {cand[1], cand[0]};
      end
      10: begin
        small_set(QAM_16);
        cand[7].q = 4'sd5;
      end
      11: qpsk_pairs();
      12: edge_pairs();
      13: begin
        qpsk_pairs();
        {pair_b[5], pair_a[5]} = {pair_b[4], pair_a[4]};
      end
      14: begin
        qpsk_pairs();
        pair_a[3].i = 4'sd3;
      end
      15: begin
        edge_pairs();
        pair_count = 32;
      end
      16: begin
        edge_pairs();
        in_tag.counter_hyp = 1'b0;
      end
      17: begin
        qpsk_pairs();
        pair_skew = -1;
      end
      default: $fatal(1, "unknown case %0d", case_id);
    endcase

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (DELAY + 4) @(posedge clk);
    $display("case %0d done", case_id);
    $finish;
  end

endmodule
