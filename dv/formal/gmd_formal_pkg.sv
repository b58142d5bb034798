// Descriptor rule shared by the proof harnesses.
package gmd_formal_pkg;
  import gmd_pkg::*;

  // A descriptor that job control accepts, at the harness's build sizes.
  function automatic logic desc_legal(input desc_t desc, input int unsigned num_rx,
                                      input int unsigned num_streams,
                                      input int unsigned max_subcarriers);
    logic legal;
    legal = desc.num_streams != '0 && desc.num_streams <= STREAM_CNT_W'(num_streams) &&
        desc.num_rx >= desc.num_streams && desc.num_rx <= STREAM_CNT_W'(num_rx) &&
        desc.num_sc != '0 && desc.num_sc <= SC_CNT_W'(max_subcarriers) && desc.num_sym != '0;
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (STREAM_CNT_W'(s) < desc.num_streams) begin
        if (desc.qam[s] < QAM_4 || desc.qam[s] > QAM_1024) legal = 1'b0;
        if (desc.mode == MODE_DRSD && desc.qam[s] > QAM_64) legal = 1'b0;
      end
    end
    if (desc.pair && (desc.mode == MODE_MMSE || desc.num_streams < STREAM_CNT_W'(2))) legal = 1'b0;
    return legal;
  endfunction

endpackage
