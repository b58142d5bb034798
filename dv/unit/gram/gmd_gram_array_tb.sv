// Flat-port harness around the Gram array for the unit test.
module gmd_gram_array_tb
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    localparam int unsigned ROW_W = $clog2(NUM_RX),
    localparam int unsigned ENTRIES = NUM_STREAMS * (NUM_STREAMS + 1) / 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          row_valid,
    input  logic [             ROW_W-1:0] row_index,
    input  logic                          row_last,
    input  logic [NUM_STREAMS*CPLX_W-1:0] row_h_norm,
    input  logic [NUM_STREAMS*CPLX_W-1:0] row_h_fold,
    input  logic [           NOISE_W-1:0] row_noise_var,
    input  logic [  $bits(pre_tag_t)-1:0] row_tag,
    output logic                          gram_valid,
    output logic [     ENTRIES*2*P_W-1:0] gram_p_upper,
    output logic [  $bits(pre_tag_t)-1:0] gram_tag
);

  gmd_row_if #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) rows ();
  gmd_gram_if #(.NUM_STREAMS(NUM_STREAMS)) gram ();

  assign rows.valid    = row_valid;
  assign rows.row      = row_index;
  assign rows.last_row = row_last;
  assign rows.h_norm   = row_h_norm;
  assign rows.h_fold   = row_h_fold;
  assign rows.noise_var = row_noise_var;
  assign rows.tag      = row_tag;

  assign gram_valid    = gram.valid;
  assign gram_p_upper  = gram.p_upper;
  assign gram_tag      = gram.tag;

  gmd_gram_array #(
      .NUM_RX(NUM_RX),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gram (
      .clk  (clk),
      .rst_n(rst_n),
      .rows (rows),
      .gram (gram)
  );

endmodule
