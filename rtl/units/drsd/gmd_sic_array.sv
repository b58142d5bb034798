// SIC lane array: the metric D of every candidate of one rotation, or of one pair slice, per cycle.
module gmd_sic_array
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
  import gmd_sic_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          gmd_cand_if.dst   cand,
          gmd_metric_if.src metric
);

  // One lane per candidate slot. Lanes beyond MAX_CANDS could never be filled, because a
  // rotation brings at most MAX_CANDS candidates in one cycle and the next one follows at once.
  localparam int unsigned LANES = MAX_CANDS;
  localparam int unsigned SIDE_DEPTH = 32;
  localparam int unsigned SIDE_ADDR_W = $clog2(SIDE_DEPTH);

  typedef struct packed {
    logic [1:0]                         rot;
    logic                               last_rot;
    logic [QAM_W-1:0]                   qam;
    ufloat_t                            lambda_inv;
    logic                               ill;
    vec_tag_t                           tag;
    slot_prior_t                        prior;
    logic [MAX_CANDS-1:0]               cand_valid;
    point_t [MAX_CANDS-1:0]             cand;
    logic [LAYERS-1:0][LAYER_IDX_W-1:0] perm;
    logic [SLICE_W-1:0]                 slice;
    logic                               last_slice;
    logic [QAM_W-1:0]                   qam2;
    slot_prior_t                        prior2;
    point_t [MAX_CANDS-1:0]             cand2;
  } side_t;

  logic         [  SIC_LATENCY:1] valid_q;
  side_t                          side_in;
  side_t                          side_out;
  logic         [SIDE_ADDR_W-1:0] side_waddr;
  logic         [SIDE_ADDR_W-1:0] side_raddr;

  z_cplx_t      [     LAYERS-1:0] z;
  logic                           soft_used;
  mult_table_t  [     LAYERS-1:0] g_table;
  mu_table_t    [     LAYERS-1:0] mu_table;
  prior_table_t [     LAYERS-1:0] prior_table;
  cmult_table_t [  OFF_PAIRS-1:0] rho_table;
  slicer_t      [     LAYERS-2:0] slicer;
  logic                           pair;
  aug_metric_t  [      LANES-1:0] lane_metric;

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[SIC_LATENCY-1:1], cand.valid};
  end

  // SIDEBAND DELAY
  // The sideband of SIC_LATENCY rotations passes the flop limit, so it waits in a ring on a
  // two-port RAM. The read address trails the write address by one less than the latency
  // because read data arrives a cycle after the request.
  always_comb begin
    side_in.rot        = cand.rot.rot;
    side_in.last_rot   = cand.rot.last_rot;
    side_in.qam        = cand.rot.layer_qam[LAYERS-1];
    side_in.lambda_inv = cand.rot.lambda_inv;
    side_in.ill        = cand.rot.ill;
    side_in.tag        = cand.tag;
    side_in.prior      = cand.rot.prior[LAYERS-1];
    side_in.cand_valid = cand.cand_valid;
    side_in.cand       = cand.cand;
    side_in.perm       = cand.rot.perm;
    side_in.slice      = cand.slice;
    side_in.last_slice = cand.last_slice;
    side_in.qam2       = cand.tag.pair ? cand.rot.layer_qam[LAYERS-2] : '0;
    side_in.prior2     = cand.tag.pair ? cand.rot.prior[LAYERS-2] : '0;
    side_in.cand2      = cand.cand2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_waddr <= '0;
      side_raddr <= SIDE_ADDR_W'(0) - SIDE_ADDR_W'(SIC_LATENCY - 1);
    end else begin
      side_waddr <= side_waddr + 1'b1;
      side_raddr <= side_raddr + 1'b1;
    end
  end

  gmd_ram_1r1w #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(side_waddr),
      .wdata(side_in),
      .re   (1'b1),
      .raddr(side_raddr),
      .rdata(side_out)
  );

  // SHARED TABLES
  gmd_sic_coef u_coef (
      .clk          (clk),
      .in_rot       (cand.rot),
      .in_pair      (cand.tag.pair),
      .out_z        (z),
      .out_soft_used(soft_used),
      .out_g        (g_table),
      .out_mu       (mu_table),
      .out_rho      (rho_table),
      .out_slicer   (slicer),
      .out_prior    (prior_table),
      .out_pair     (pair)
  );

  // LANES
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gmd_sic_lane u_lane (
        .clk         (clk),
        .in_cand     (cand.cand[l]),
        .in_cand2    (cand.cand2[l]),
        .in_z        (z),
        .in_soft_used(soft_used),
        .in_g        (g_table),
        .in_mu       (mu_table),
        .in_prior    (prior_table),
        .in_rho      (rho_table),
        .in_slicer   (slicer),
        .in_pair     (pair),
        .out_metric  (lane_metric[l])
    );
  end

  assign metric.valid      = valid_q[SIC_LATENCY];
  assign metric.rot        = side_out.rot;
  assign metric.last_rot   = side_out.last_rot;
  assign metric.qam        = side_out.qam;
  assign metric.lambda_inv = side_out.lambda_inv;
  assign metric.ill        = side_out.ill;
  assign metric.tag        = side_out.tag;
  assign metric.prior      = side_out.prior;
  assign metric.cand_valid = side_out.cand_valid;
  assign metric.cand       = side_out.cand;
  assign metric.metric     = lane_metric;
  assign metric.perm       = side_out.perm;
  assign metric.slice      = side_out.slice;
  assign metric.last_slice = side_out.last_slice;
  assign metric.qam2       = side_out.qam2;
  assign metric.prior2     = side_out.prior2;
  assign metric.cand2      = side_out.cand2;

endmodule
