// Gram input register and conversion of P's blocks to block floating point.
module gmd_inv_front
  import gmd_pkg::*;
  import gmd_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_W-1:0] phase,
    gmd_gram_if.dst gram,
    output logic launch,  // high at phase 7 before the subcarrier's A request
    output cupper_t a_upper,
    output mexp_t a_x,
    output logic [INV_MANT_W-1:0] a_lambda,
    output cmat_t b_mat,
    output mexp_t b_x,
    output cupper_t d_upper,
    output mexp_t d_x,
    output logic [NUM_STREAMS-1:0][P_W-1:0] p_diag,  // real parts, unsigned
    output pre_tag_t tag
);

  localparam int unsigned PAD_N = (NUM_STREAMS > DIM) ? 2 * DIM : DIM;
  localparam int unsigned ENTRIES = NUM_STREAMS * (NUM_STREAMS + 1) / 2;
  localparam int unsigned UPPER_COMPS = 2 * UPPER;
  localparam int unsigned BLOCK_COMPS = 2 * CELLS;
  localparam int unsigned PHASE_START = 3;
  localparam logic signed [P_W-1:0] ONE = P_W'(2 ** P_FRAC);

  // INPUT HOLD
  // The subcarrier waits here for phase 3 so that the request lands on phase 0. The hold register
  // follows the port in every cycle it is free, which keeps gram.valid off its enables, and
  // gram.valid itself is registered at the port.
  logic     [ENTRIES-1:0][2*P_W-1:0] p_q;
  pre_tag_t                          tag_in_q;
  logic                              valid_q;
  logic                              pending;
  logic                              held;
  logic                              start;

  assign held  = valid_q || pending;
  assign start = held && (phase == PHASE_W'(PHASE_START));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      pending <= 1'b0;
    end else begin
      valid_q <= gram.valid;
      pending <= held && !start;
    end
  end

  // A start frees the register in the cycle that the next subcarrier may arrive.
  always_ff @(posedge clk) begin
    if (!held || start) begin
      p_q      <= gram.p_upper;
      tag_in_q <= gram.tag;
    end
  end

  // PADDED MATRIX
  function automatic logic [2*P_W-1:0] entry(input int unsigned i, input int unsigned j);
    if (j < NUM_STREAMS) begin
      if (i == j) return {P_W'(0), p_q[upper_index(i, j, NUM_STREAMS)][P_W-1:0]};
      return p_q[upper_index(i, j, NUM_STREAMS)];
    end
    return (i == j) ? {P_W'(0), ONE} : '0;
  endfunction

  logic [UPPER_COMPS-1:0][P_W-1:0] a_comp;
  logic [UPPER_COMPS-1:0][P_W-1:0] d_comp;
  logic [BLOCK_COMPS-1:0][P_W-1:0] b_comp;

  always_comb begin
    a_comp = '0;
    d_comp = '0;
    b_comp = '0;
    for (int unsigned i = 0; i < DIM; i++) begin
      for (int unsigned j = i; j < DIM; j++) begin
        {a_comp[2*upper_index(i, j, DIM)+1], a_comp[2*upper_index(i, j, DIM)]} = entry(i, j);
        if (PAD_N > DIM) begin
          {d_comp[2*upper_index(i, j, DIM)+1], d_comp[2*upper_index(i, j, DIM)]} =
              entry(i + DIM, j + DIM);
        end
      end
      for (int unsigned j = 0; j < DIM; j++) begin
        if (PAD_N > DIM)
          {b_comp[2*mat_index(i, j)+1], b_comp[2*mat_index(i, j)]} = entry(i, j + DIM);
      end
    end
  end

  // BLOCK NORMALIZATION
  localparam weight_t P_WEIGHT = -weight_t'(P_FRAC);

  logic [UPPER_COMPS-1:0][INV_MANT_W-1:0] a_mant;
  logic [UPPER_COMPS-1:0][INV_MANT_W-1:0] d_mant;
  logic [BLOCK_COMPS-1:0][INV_MANT_W-1:0] b_mant;
  logic                                   norm_done;

  gmd_cmat_norm #(
      .N     (UPPER_COMPS),
      .IN_W  (P_W),
      .OUT_W (INV_MANT_W),
      .TARGET(INV_FRAC),
      .X_W   (INV_EXP_W),
      .X_MIN (MEXP_MIN),
      .X_MAX (MEXP_MAX),
      .X_ZERO(MEXP_MIN)
  ) u_norm_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_en    (start),
      .in_comp  (a_comp),
      .in_weight(P_WEIGHT),
      .out_en   (norm_done),
      .out_mant (a_mant),
      .out_x    (a_x)
  );

  if (PAD_N > DIM) begin : g_block
    logic unused_d_done;
    logic unused_b_done;

    gmd_cmat_norm #(
        .N     (UPPER_COMPS),
        .IN_W  (P_W),
        .OUT_W (INV_MANT_W),
        .TARGET(INV_FRAC),
        .X_W   (INV_EXP_W),
        .X_MIN (MEXP_MIN),
        .X_MAX (MEXP_MAX),
        .X_ZERO(MEXP_MIN)
    ) u_norm_d (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_en    (start),
        .in_comp  (d_comp),
        .in_weight(P_WEIGHT),
        .out_en   (unused_d_done),
        .out_mant (d_mant),
        .out_x    (d_x)
    );

    gmd_cmat_norm #(
        .N     (BLOCK_COMPS),
        .IN_W  (P_W),
        .OUT_W (INV_MANT_W),
        .TARGET(INV_FRAC),
        .X_W   (INV_EXP_W),
        .X_MIN (MEXP_MIN),
        .X_MAX (MEXP_MAX),
        .X_ZERO(MEXP_MIN)
    ) u_norm_b (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_en    (start),
        .in_comp  (b_comp),
        .in_weight(P_WEIGHT),
        .out_en   (unused_b_done),
        .out_mant (b_mant),
        .out_x    (b_x)
    );
  end else begin : g_single
    logic unused_comp;
    assign unused_comp = ^{d_comp, b_comp};
    assign d_mant = '0;
    assign b_mant = '0;
    assign d_x    = mexp_t'(MEXP_MIN);
    assign b_x    = mexp_t'(MEXP_MIN);
  end

  assign a_upper = cupper_t'(a_mant);
  assign d_upper = cupper_t'(d_mant);
  assign b_mat   = cmat_t'(b_mant);

  // LAMBDA AT A'S EXPONENT
  logic lambda_done;
  logic launch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_done <= 1'b0;
      launch_q    <= 1'b0;
    end else begin
      lambda_done <= norm_done;
      launch_q    <= lambda_done;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_done) a_lambda <= lambda_at(tag.lambda, a_x);
    if (start) tag <= tag_in_q;
  end

  // P DIAGONAL
  always_ff @(posedge clk) begin
    if (start) begin
      for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
        p_diag[k] <= p_q[upper_index(k, k, NUM_STREAMS)][P_W-1:0];
      end
    end
  end

  assign launch = launch_q;

endmodule
