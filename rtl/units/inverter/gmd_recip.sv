// Newton-Raphson reciprocal of a normalized unsigned mantissa.
module gmd_recip #(
    parameter int unsigned IN_W  = 30,
    parameter int unsigned OUT_W = 26
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] in_x,  // MSB set, value in [0.5, 1)
    output logic [OUT_W-1:0] out_y  // U1.(OUT_W-1), 13 cycles after in_x
);

  localparam int unsigned SEED_IDX_W = 6;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned SEEDS = 1 << SEED_IDX_W;
  localparam int unsigned MID_W = 20;  // first iterate
  localparam int unsigned ERR1_W = 20;  // error term fraction bits, first iteration
  localparam int unsigned ERR2_W = OUT_W + 4;

  typedef logic [SEED_W-1:0] seed_t;
  typedef seed_t [SEEDS-1:0] seed_table_t;

  // Entry i is 1 / (0.5 + (i + 0.5) / 128) rounded to U1.9.
  function automatic seed_table_t seed_table();
    seed_table_t table_out;
    for (int i = 0; i < SEEDS; i++) begin
      table_out[i] = SEED_W'(((1 << 18) / (129 + 2 * i) + 1) / 2);
    end
    return table_out;
  endfunction

  localparam seed_table_t SEED_TABLE = seed_table();

  // SEED
  logic  [IN_W-1:0] x_seed;
  seed_t            seed;

  always_ff @(posedge clk) begin
    x_seed <= in_x;
    seed   <= SEED_TABLE[in_x[IN_W-2-:SEED_IDX_W]];
  end

  // FIRST ITERATION
  logic [MID_W-1:0] y_mid;

  gmd_recip_iter #(
      .X_W  (IN_W),
      .Y_W  (SEED_W),
      .ERR_W(ERR1_W),
      .OUT_W(MID_W)
  ) u_iter1 (
      .clk  (clk),
      .x    (x_seed),
      .y    (seed),
      .y_out(y_mid)
  );

  // SECOND ITERATION
  logic [IN_W-1:0] x_mid;

  gmd_ldl_delay #(
      .W    (IN_W),
      .DEPTH(6)
  ) u_x_delay (
      .clk     (clk),
      .in_data (x_seed),
      .out_data(x_mid)
  );

  gmd_recip_iter #(
      .X_W  (IN_W),
      .Y_W  (MID_W),
      .ERR_W(ERR2_W),
      .OUT_W(OUT_W)
  ) u_iter2 (
      .clk  (clk),
      .x    (x_mid),
      .y    (y_mid),
      .y_out(out_y)
  );

endmodule
