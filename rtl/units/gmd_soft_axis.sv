// Mean and variance of one Gray-coded axis from the table indices of its bits.
module gmd_soft_axis
  import gmd_pkg::*;
#(
    localparam int unsigned INDEX_W = 9,
    localparam int unsigned MU_W = 21,  // mu, level units with 15 fraction bits
    localparam int unsigned SIGMA2_W = 25  // sigma^2, same units
) (
    input logic clk,
    input logic [MAX_AXIS_BITS-1:0][INDEX_W-1:0] in_index,  // bit 0 lowest, not registered
    input logic [MAX_AXIS_BITS-1:0] in_negative,
    input logic [2:0] in_axis_bits,
    output logic signed [MU_W-1:0] out_mu,
    output logic [SIGMA2_W-1:0] out_sigma2
);

  localparam int unsigned TABLE_W = 16;
  localparam int unsigned LAST_STEP = MAX_AXIS_BITS;
  localparam int unsigned MEAN_1_W = 17;
  localparam int unsigned SQUARE_1_W = 19;
  localparam int unsigned VAR_1_W = 17;
  localparam logic [MEAN_1_W-1:0] MEAN_1_BASE = MEAN_1_W'(1) << 16;  // 2^(p + 15) at p = 1
  localparam logic [SQUARE_1_W-1:0] SQUARE_1_BASE = (SQUARE_1_W'(1) << 17) + (SQUARE_1_W'(1) << 15);

  typedef struct packed {
    logic [TABLE_W-1:0] tanh_value;
    logic               negative;
    logic [TABLE_W-1:0] sech2_value;
    logic [TABLE_W-1:0] tanh2_value;
  } entry_t;

  logic        [MAX_AXIS_BITS-1:0][TABLE_W-1:0] tanh_value;
  logic        [MAX_AXIS_BITS-1:0][TABLE_W-1:0] sech2_value;
  logic        [MAX_AXIS_BITS-1:0][TABLE_W-1:0] tanh2_value;
  logic        [MAX_AXIS_BITS-1:0][INDEX_W-1:0] table_index;
  logic        [MAX_AXIS_BITS-1:0]              table_negative;
  entry_t      [MAX_AXIS_BITS-1:0]              entry_q;

  logic        [              2:0]              axis_bits_q;
  logic        [     MEAN_1_W-1:0]              mean_1;
  logic        [   SQUARE_1_W-1:0]              square_1;
  logic        [      VAR_1_W-1:0]              var_1;
  logic signed [         MU_W-1:0]              mu_1;
  logic        [              2:0]              axis_bits_1;

  // INDEX DELAY
  // Bit k is looked up 2k - 1 cycles after the input, one cycle ahead of its step.
  assign table_index[0]    = in_index[0];
  assign table_negative[0] = in_negative[0];

  for (genvar k = 1; k < MAX_AXIS_BITS; k++) begin : g_index_delay
    logic [2*k-2:0][INDEX_W-1:0] index_q;
    logic [2*k-2:0]              negative_q;

    always_ff @(posedge clk) begin
      index_q[0]    <= in_index[k];
      negative_q[0] <= in_negative[k];
      for (int d = 1; d <= 2 * k - 2; d++) begin
        index_q[d]    <= index_q[d-1];
        negative_q[d] <= negative_q[d-1];
      end
    end

    assign table_index[k]    = index_q[2*k-2];
    assign table_negative[k] = negative_q[2*k-2];
  end

  // TABLE LOOKUP
  for (genvar k = 0; k < MAX_AXIS_BITS; k++) begin : g_table
    gmd_soft_sym_tables u_tables (
        .index      (table_index[k]),
        .tanh_value (tanh_value[k]),
        .sech2_value(sech2_value[k]),
        .tanh2_value(tanh2_value[k])
    );

    always_ff @(posedge clk) begin
      entry_q[k].tanh_value  <= tanh_value[k];
      entry_q[k].negative    <= table_negative[k];
      entry_q[k].sech2_value <= sech2_value[k];
      entry_q[k].tanh2_value <= tanh2_value[k];
    end
  end

  always_ff @(posedge clk) axis_bits_q <= in_axis_bits;

  // FIRST STEP
  // With E_0 = S_0 = 1.0 and V_0 = 0 the first step needs no product.
  always_ff @(posedge clk) begin
    if (entry_q[0].negative) begin
      mean_1   <= MEAN_1_BASE - MEAN_1_W'(entry_q[0].tanh_value);
      square_1 <= SQUARE_1_BASE - (SQUARE_1_W'(entry_q[0].tanh_value) << 2);
      mu_1     <= MU_W'(entry_q[0].tanh_value);
    end else begin
      mean_1   <= MEAN_1_BASE + MEAN_1_W'(entry_q[0].tanh_value);
      square_1 <= SQUARE_1_BASE + (SQUARE_1_W'(entry_q[0].tanh_value) << 2);
      mu_1     <= -MU_W'(entry_q[0].tanh_value);
    end
    var_1       <= VAR_1_W'(entry_q[0].sech2_value);
    axis_bits_1 <= axis_bits_q;
  end

  // LATER STEPS
  // Steps pass their results on at full width, each step reading only the bits its inputs can
  // occupy.
  // The last step's mean, square and axis bits are left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic        [LAST_STEP:1][    MU_W-1:0] mean_chain;
  logic        [LAST_STEP:1][    MU_W+5:0] square_chain;
  logic        [LAST_STEP:1][         2:0] axis_bits_chain;
  // verilator lint_on UNUSEDSIGNAL
  logic        [LAST_STEP:1][SIGMA2_W-1:0] var_chain;
  logic signed [LAST_STEP:1][    MU_W-1:0] mu_chain;

  assign mean_chain[1]      = (MU_W)'(mean_1);
  assign square_chain[1]    = (MU_W + 6)'(square_1);
  assign var_chain[1]       = SIGMA2_W'(var_1);
  assign mu_chain[1]        = mu_1;
  assign axis_bits_chain[1] = axis_bits_1;

  for (genvar p = 2; p <= LAST_STEP; p++) begin : g_step
    logic [  p+15:0] mean;
    logic [2*p+16:0] square;
    logic [2*p+14:0] variance;

    gmd_soft_step #(
        .STEP(p)
    ) u_step (
        .clk          (clk),
        .in_tanh      (entry_q[p-1].tanh_value),
        .in_negative  (entry_q[p-1].negative),
        .in_sech2     (entry_q[p-1].sech2_value),
        .in_tanh2     (entry_q[p-1].tanh2_value),
        .in_mean      (mean_chain[p-1][p+14:0]),
        .in_square    (square_chain[p-1][2*p+14:0]),
        .in_variance  (var_chain[p-1][2*p+12:0]),
        .in_mu        (mu_chain[p-1]),
        .in_axis_bits (axis_bits_chain[p-1]),
        .out_mean     (mean),
        .out_square   (square),
        .out_variance (variance),
        .out_mu       (mu_chain[p]),
        .out_axis_bits(axis_bits_chain[p])
    );

    assign mean_chain[p]   = (MU_W)'(mean);
    assign square_chain[p] = (MU_W + 6)'(square);
    assign var_chain[p]    = SIGMA2_W'(variance);
  end

  assign out_mu     = mu_chain[LAST_STEP];
  assign out_sigma2 = var_chain[LAST_STEP];

endmodule
