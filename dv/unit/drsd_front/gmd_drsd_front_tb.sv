// Flat-port harness around gmd_drsd_front for the unit test.
module gmd_drsd_front_tb
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    localparam int unsigned WORD_W = state_word_w(NUM_RX)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            det_valid,
    input  logic                            det_half,
    input  logic     [NUM_RX-1:0][CPLX_W-1:0] det_y,
    input  logic     [WORD_W-1:0]             det_state,
    input  vec_tag_t                          det_tag,
    input  prior_rec_t                        det_prior,
    output logic                              rot_valid,
    output rot_t                              rot_rot,
    output vec_tag_t                          rot_tag
);

  gmd_det_if #(
      .NUM_RX(NUM_RX),
      .WORD_W(WORD_W)
  ) det_bus ();

  gmd_rot_if rot_bus ();

  assign det_bus.valid = det_valid;
  assign det_bus.half  = det_half;
  assign det_bus.y     = det_y;
  assign det_bus.state = det_state;
  assign det_bus.tag   = det_tag;
  assign det_bus.prior = det_prior;

  gmd_drsd_front #(
      .NUM_RX(NUM_RX)
  ) u_front (
      .clk  (clk),
      .rst_n(rst_n),
      .det  (det_bus.dst),
      .rot  (rot_bus.src)
  );

  assign rot_valid = rot_bus.valid;
  assign rot_rot   = rot_bus.rot;
  assign rot_tag   = rot_bus.tag;

endmodule
