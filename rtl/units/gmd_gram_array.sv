// Upper triangle of the regularized Gram matrix, one complex MAC per entry.
module gmd_gram_array
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8
) (
    input logic           clk,
    input logic           rst_n,
          gmd_row_if.dst  rows,
          gmd_gram_if.src gram
);

  localparam int unsigned ROW_W = $clog2(NUM_RX);
  localparam int unsigned ENTRIES = NUM_STREAMS * (NUM_STREAMS + 1) / 2;
  localparam int unsigned PROD_W = 2 * IQ_W;  // Q2.30
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic signed [P_W-1:0] P_ONE = P_W'(1) << P_FRAC;

  typedef logic signed [IQ_W-1:0] comp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [P_W-1:0] acc_t;

  logic                                  in_valid;
  logic     [      ROW_W-1:0]            in_row;
  logic                                  in_last;
  comp_t    [NUM_STREAMS-1:0]            h_re;
  comp_t    [NUM_STREAMS-1:0]            h_im;

  logic     [            2:0]            valid;
  logic     [            1:0]            first;
  logic     [            2:0]            last;
  pre_tag_t [            2:0]            tag;

  sum_t     [    ENTRIES-1:0]            sum_re;
  sum_t     [    ENTRIES-1:0]            sum_im;
  acc_t     [    ENTRIES-1:0]            acc_re;
  acc_t     [    ENTRIES-1:0]            acc_im;

  logic                                  out_valid;
  logic     [    ENTRIES-1:0][2*P_W-1:0] out_p;
  pre_tag_t                              out_tag;

  assign in_valid = rows.valid;
  assign in_row   = rows.row;
  assign in_last  = rows.last_row;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      h_re[s] = rows.h_norm[s][IQ_W-1:0];
      h_im[s] = rows.h_norm[s][CPLX_W-1:IQ_W];
    end
  end

  // CONTROL PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid     <= '0;
      out_valid <= 1'b0;
    end else begin
      valid     <= {valid[1:0], in_valid};
      out_valid <= valid[2] && last[2];
    end
  end

  always_ff @(posedge clk) begin
    first <= {first[0], in_row == ROW_W'(0)};
    last  <= {last[1:0], in_last};
    tag   <= {tag[1:0], rows.tag};
  end

  // PRODUCTS, SUMS AND ACCUMULATION
  for (genvar i = 0; i < NUM_STREAMS; i++) begin : g_row
    for (genvar j = i; j < NUM_STREAMS; j++) begin : g_col
      localparam int unsigned N = i * NUM_STREAMS - i * (i - 1) / 2 + (j - i);

      if (i == j) begin : g_diag
        prod_t re_re;
        prod_t im_im;

        always_ff @(posedge clk) begin
          re_re     <= h_re[i] * h_re[i];
          im_im     <= h_im[i] * h_im[i];
          sum_re[N] <= SUM_W'(re_re) + SUM_W'(im_im);
        end

        assign sum_im[N] = '0;
      end else begin : g_off
        prod_t re_re;
        prod_t im_im;
        prod_t re_im;
        prod_t im_re;

        always_ff @(posedge clk) begin
          re_re     <= h_re[i] * h_re[j];
          im_im     <= h_im[i] * h_im[j];
          re_im     <= h_re[i] * h_im[j];
          im_re     <= h_im[i] * h_re[j];
          sum_re[N] <= SUM_W'(re_re) + SUM_W'(im_im);
          sum_im[N] <= SUM_W'(re_im) - SUM_W'(im_re);
        end
      end

      always_ff @(posedge clk) begin
        if (valid[1]) begin
          acc_re[N] <= (first[1] ? '0 : acc_re[N]) + P_W'(sum_re[N]);
          acc_im[N] <= (first[1] ? '0 : acc_im[N]) + P_W'(sum_im[N]);
        end
      end

      // REGULARIZATION AND PADDING
      always_ff @(posedge clk) begin
        if (STREAM_CNT_W'(j) >= tag[2].num_streams) begin
          out_p[N] <= {P_W'(0), (i == j) ? P_ONE : P_W'(0)};
        end else if (i == j) begin
          out_p[N] <= {P_W'(0), acc_re[N] + acc_t'(tag[2].lambda)};
        end else begin
          out_p[N] <= {acc_im[N], acc_re[N]};
        end
      end
    end
  end

  always_ff @(posedge clk) out_tag <= tag[2];

  assign gram.valid   = out_valid;
  assign gram.p_upper = out_p;
  assign gram.tag     = out_tag;

endmodule
