// Conditional estimates t = z_2 - rho_23 x_b of layer 2 for the candidate engines.
module gmd_cand_pair_est
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned ESTIMATE_W = 28,
    parameter int unsigned RHO_MULT_W = 26,
    parameter int unsigned ENGINES = 3
) (
    input logic clk,
    input point_t [ENGINES-1:0] in_point,  // x_b of each engine
    input logic [3:0][RHO_MULT_W-1:0] in_rho_re,  // rho times 1, 3, 5 and 7
    input logic [3:0][RHO_MULT_W-1:0] in_rho_im,
    input z_cplx_t in_z,  // z_2
    input coef_t in_g,  // g_2
    input logic [QAM_W-1:0] in_code,
    output logic signed [ESTIMATE_W-1:0] out_est_i[ENGINES],  // two stages later
    output logic signed [ESTIMATE_W-1:0] out_est_q[ENGINES],
    output coef_t out_g,
    output logic [QAM_W-1:0] out_code
);

  typedef struct packed {
    logic                         negate;  // level below zero
    logic signed [RHO_MULT_W-1:0] value;   // rho times the level magnitude
  } product_t;

  function automatic product_t product(input logic [3:0][RHO_MULT_W-1:0] rho_mult,
                                       input logic signed [LEVEL_W-1:0] level);
    logic [LEVEL_W-1:0] magnitude;
    product_t out;
    magnitude  = level[LEVEL_W-1] ? LEVEL_W'(-level) : LEVEL_W'(level);
    out.negate = level[LEVEL_W-1];
    out.value  = $signed(rho_mult[2'(magnitude>>1)]);
    return out;
  endfunction

  function automatic logic signed [ESTIMATE_W-1:0] signed_term(input product_t term);
    return term.negate ? -ESTIMATE_W'(term.value) : ESTIMATE_W'(term.value);
  endfunction

  // PRODUCTS
  // rho x with both parts of x odd and at most 7 in magnitude is a selected multiple of rho.
  product_t re_re_q[ENGINES];
  product_t im_im_q[ENGINES];
  product_t re_im_q[ENGINES];
  product_t im_re_q[ENGINES];
  z_cplx_t z_q;
  coef_t g_q;
  logic [QAM_W-1:0] code_q;

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      re_re_q[engine] <= product(in_rho_re, in_point[engine].i);
      im_im_q[engine] <= product(in_rho_im, in_point[engine].q);
      re_im_q[engine] <= product(in_rho_re, in_point[engine].q);
      im_re_q[engine] <= product(in_rho_im, in_point[engine].i);
    end
    z_q    <= in_z;
    g_q    <= in_g;
    code_q <= in_code;
  end

  // COMPLEX SUBTRACTION
  always_ff @(posedge clk) begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      logic signed [ESTIMATE_W-1:0] re_re;
      logic signed [ESTIMATE_W-1:0] im_im;
      logic signed [ESTIMATE_W-1:0] re_im;
      logic signed [ESTIMATE_W-1:0] im_re;
      re_re = signed_term(re_re_q[engine]);
      im_im = signed_term(im_im_q[engine]);
      re_im = signed_term(re_im_q[engine]);
      im_re = signed_term(im_re_q[engine]);
      out_est_i[engine] <= ESTIMATE_W'(z_q.re) - re_re + im_im;
      out_est_q[engine] <= ESTIMATE_W'(z_q.im) - re_im - im_re;
    end
    out_g    <= g_q;
    out_code <= code_q;
  end

endmodule
