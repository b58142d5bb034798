// Pipelined reciprocal square root of a U0.32 value by two Newton-Raphson steps.
module gmd_rsqrt #(
    parameter int unsigned TAG_W = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [     31:0] in_value,   // nonzero
    input  logic [TAG_W-1:0] in_tag,
    output logic             out_valid,
    output logic [     20:0] out_root,   // U1.20
    output logic [     19:0] out_mant,   // U0.20, in [0.25, 1)
    output logic [      3:0] out_shift,  // value = mant x 4^-shift
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned FRAC = 20;
  localparam logic [21:0] THREE = 22'(3) << FRAC;

  logic [STAGES-1:0]            valid;
  logic [STAGES-1:0][TAG_W-1:0] tag;
  logic [STAGES-1:0][     19:0] mant;
  logic [STAGES-1:0][      3:0] shift;

  logic [       3:0]            norm_shift;
  logic [       8:0]            seed;
  logic [       3:0][      8:0] y0;  // seed and its copies up to the first update
  logic [      17:0]            s0;
  logic [      20:0]            q0;
  logic [      21:0]            t0;
  logic [       3:0][     20:0] y1;  // first estimate and its copies up to the second update
  logic [      21:0]            s1;
  logic [      20:0]            q1;
  logic [      21:0]            t1;
  logic [      20:0]            root;

  // VALID AND SIDEBAND PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    for (int i = 1; i < STAGES; i++) begin
      tag[i]   <= tag[i-1];
      mant[i]  <= mant[i-1];
      shift[i] <= shift[i-1];
    end
  end

  // NORMALIZE BY AN EVEN SHIFT
  always_comb begin
    norm_shift = '0;
    for (int b = 0; b < 32; b++) begin
      if (in_value[b]) norm_shift = 4'((31 - b) / 2);
    end
  end

  always_ff @(posedge clk) begin
    shift[0] <= norm_shift;
    mant[0]  <= 20'((in_value << {norm_shift, 1'b0}) >> 12);
  end

  // SEED
  gmd_rsqrt_seed u_seed (
      .index(mant[0][19:14]),
      .seed (seed)
  );

  always_ff @(posedge clk) y0 <= {y0[2:0], seed};

  // FIRST ITERATION
  always_ff @(posedge clk) begin
    s0 <= 18'(y0[0] * y0[0]);
    q0 <= 21'((38'(mant[2]) * 38'(s0)) >> 16);
    t0 <= THREE - 22'(q0);
    y1 <= {y1[2:0], 21'((31'(y0[3]) * 31'(t0)) >> 9)};
  end

  // SECOND ITERATION
  always_ff @(posedge clk) begin
    s1   <= 22'((42'(y1[0]) * 42'(y1[0])) >> FRAC);
    q1   <= 21'((42'(mant[6]) * 42'(s1)) >> FRAC);
    t1   <= THREE - 22'(q1);
    root <= 21'((43'(y1[3]) * 43'(t1)) >> 21);
  end

  assign out_valid = valid[STAGES-1];
  assign out_root  = root;
  assign out_mant  = mant[STAGES-1];
  assign out_shift = shift[STAGES-1];
  assign out_tag   = tag[STAGES-1];

endmodule
