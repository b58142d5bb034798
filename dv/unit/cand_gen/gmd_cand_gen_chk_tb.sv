// Drives one rotation's candidate list straight into gmd_cand_gen_chk, legal or broken by +CASE.
module gmd_cand_gen_chk_tb;
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;

  localparam int unsigned LATENCY = 8;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         in_valid = 1'b0;
  rot_t                         in_rot = '0;
  vec_tag_t                     in_tag = '0;
  logic [LATENCY-1:0]           valid_delay = '0;
  rot_t                         rot_delay [LATENCY];
  vec_tag_t                     tag_delay [LATENCY];
  logic [MAX_CANDS-1:0]         cand_valid = '0;
  point_t [MAX_CANDS-1:0]       cand = '0;
  int                           case_id;

  always #5 clk = ~clk;

  // FIXED-LATENCY PASS-THROUGH
  always_ff @(posedge clk) begin
    valid_delay <= {valid_delay[LATENCY-2:0], in_valid};
    rot_delay[0] <= in_rot;
    tag_delay[0] <= in_tag;
    for (int i = 1; i < LATENCY; i++) begin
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
      .out_valid     (valid_delay[LATENCY-1]),
      .out_rot       (rot_delay[LATENCY-1]),
      .out_tag       (tag_delay[LATENCY-1]),
      .out_cand_valid(cand_valid),
      .out_cand      (cand)
  );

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
      default: $fatal(1, "unknown case %0d", case_id);
    endcase

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    $display("case %0d done", case_id);
    $finish;
  end

endmodule
