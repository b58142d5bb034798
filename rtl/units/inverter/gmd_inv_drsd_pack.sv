// DRSD state word assembly from the folded rows, the rotations and the subcarrier fields.
module gmd_inv_drsd_pack
  import gmd_pkg::*;
  import gmd_drsd_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned WORD_W = state_word_w(NUM_RX)
) (
    input  logic                                              word,
    input  logic       [      NUM_RX-1:0][LAYERS-1:0][CPLX_W-1:0] h_fold,  // antenna, stream
    input  rot_state_t [   ROTATIONS-1:0]                         rots,
    input  logic       [       EXP_W-1:0]                         e,
    input  logic       [         P_W-1:0]                         lambda_d,
    input  ufloat_t                                               lambda_inv,
    input  logic                                                  ill,
    input  logic       [STREAM_CNT_W-1:0]                         num_streams,
    output logic       [      WORD_W-1:0]                         data
);

  localparam int unsigned ROW_W = CPLX_W * NUM_RX;
  localparam int unsigned ROW_BLOCK_W = ROW_W + HW_EXP_W;
  localparam int unsigned SC_BASE = sc_fields_base(NUM_RX);
  localparam int unsigned VECTOR_W = 2 * WORD_W;
  localparam int unsigned SHIFT_MAX = IQ_W - 1;
  localparam int unsigned LEN_W = $clog2(IQ_W + 1);

  typedef logic signed [IQ_W-1:0] iq_t;

  if (SC_BASE + EXP_W + P_W + UFLOAT_W + 1 > VECTOR_W) begin : g_fit_check
    $error("DRSD state does not fit two state words");
  end

  // ROW NORMALIZATION
  // The conjugate of a -1.0 imaginary part saturates, and a row that holds it keeps a zero shift.
  logic [LAYERS-1:0][ROW_W-1:0] hw;
  logic [LAYERS-1:0][HW_EXP_W-1:0] hw_exp;

  function automatic logic [LEN_W-1:0] bitlen(input logic [IQ_W:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b <= IQ_W; b++) begin
      if (value[b]) length = LEN_W'(b + 1);
    end
    return length;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < LAYERS; k++) begin
      logic signed [IQ_W:0] re;
      logic signed [IQ_W:0] im;
      logic [IQ_W:0]        magnitude;
      logic [IQ_W:0]        spread;
      logic                 nonzero;
      logic [LEN_W-1:0]     length;
      logic [LEN_W-1:0]     shift;
      iq_t                  re_out;
      iq_t                  im_out;

      spread  = '0;
      nonzero = 1'b0;
      re_out  = '0;
      im_out  = '0;
      for (int unsigned j = 0; j < NUM_RX; j++) begin
        re = (IQ_W + 1)'(iq_t'(h_fold[j][k][IQ_W-1:0]));
        im = -(IQ_W + 1)'(iq_t'(h_fold[j][k][CPLX_W-1:IQ_W]));
        magnitude = re[IQ_W] ? ~re : re;
        spread = spread | magnitude;
        magnitude = im[IQ_W] ? ~im : im;
        spread = spread | magnitude;
        nonzero = nonzero | (re != '0) | (im != '0);
      end
      length = bitlen(spread);
      shift  = (!nonzero || length > LEN_W'(SHIFT_MAX)) ? '0 : LEN_W'(SHIFT_MAX) - length;

      hw[k]     = '0;
      hw_exp[k] = '0;
      if (STREAM_CNT_W'(k) < num_streams) begin
        for (int unsigned j = 0; j < NUM_RX; j++) begin
          re = (IQ_W + 1)'(iq_t'(h_fold[j][k][IQ_W-1:0]));
          im = -(IQ_W + 1)'(iq_t'(h_fold[j][k][CPLX_W-1:IQ_W]));
          re_out = iq_t'(re[IQ_W-1:0] << shift);
          im_out = (im == (IQ_W + 1)'(2 ** (IQ_W - 1))) ? iq_t'(2 ** (IQ_W - 1) - 1) :
              iq_t'(im[IQ_W-1:0] << shift);
          hw[k][CPLX_W*j+:CPLX_W] = {im_out, re_out};
        end
        hw_exp[k] = -HW_EXP_W'(shift);
      end
    end
  end

  // STATE VECTOR
  logic [VECTOR_W-1:0] vector;

  always_comb begin
    vector = '0;
    for (int unsigned k = 0; k < LAYERS; k++) begin
      vector[row_block_base(NUM_RX, k)+:ROW_BLOCK_W] = {hw_exp[k], hw[k]};
    end
    for (int unsigned r = 0; r < ROTATIONS; r++) begin
      if (STREAM_CNT_W'(r) < num_streams) vector[rot_block_base(NUM_RX, r)+:ROT_BLOCK_W] = rots[r];
    end
    vector[SC_BASE+:EXP_W] = e;
    vector[SC_BASE+EXP_W+:P_W] = lambda_d;
    vector[SC_BASE+EXP_W+P_W+:UFLOAT_W] = lambda_inv;
    vector[SC_BASE+EXP_W+P_W+UFLOAT_W] = ill;
  end

  assign data = word ? vector[WORD_W+:WORD_W] : vector[WORD_W-1:0];

endmodule
