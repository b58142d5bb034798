// Per-subcarrier stage pipes of the inverter schedules, advanced once a period.
module gmd_inv_stages
  import gmd_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned STAGES      = 8,
    parameter int unsigned DIAG_STAGES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic shift,  // last cycle of a period
    input logic launch,
    input logic [STAGES-1:0] ill_next,  // ill with this cycle's flags
    input pre_tag_t tag,
    input logic [NUM_STREAMS-1:0][P_W-1:0] p_diag,
    output logic [STAGES-1:0] live,
    output logic [STAGES-1:0] ill,
    output pre_tag_t tags[STAGES],
    output logic [NUM_STREAMS-1:0][P_W-1:0] p_diags[DIAG_STAGES]
);

  // LIVE AND ILL-CONDITIONED
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      ill  <= '0;
    end else if (shift) begin
      live <= {live[STAGES-2:0], launch};
      ill  <= {ill_next[STAGES-2:0], 1'b0};
    end else begin
      ill <= ill_next;
    end
  end

  // TAGS AND P DIAGONALS
  always_ff @(posedge clk) begin
    if (shift) begin
      tags[0] <= tag;
      for (int unsigned k = 1; k < STAGES; k++) tags[k] <= tags[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      p_diags[0] <= p_diag;
      for (int unsigned k = 1; k < DIAG_STAGES; k++) p_diags[k] <= p_diags[k-1];
    end
  end

endmodule
