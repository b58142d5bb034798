// APB4 register file of job control.
module gmd_apb_regs
  import gmd_pkg::*;
  import gmd_job_pkg::*;
#(
    parameter int unsigned NUM_RX = 8,
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned MAX_SUBCARRIERS = 1024
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // CONFIGURATION
    output desc_t                   staged_desc,
    output logic  [    FLOOR_W-1:0] reg_floor,
    output logic  [ILL_SHIFT_W-1:0] ill_shift,

    // COMMANDS, one cycle after their access phase
    output logic                push_cmd,
    output logic                abort_cmd,
    output logic                abort_stage_det,
    output logic [PKT_ID_W-1:0] abort_id,
    output logic                cmpl_pop_cmd,
    output logic                release_cmd,
    output logic [PKT_ID_W-1:0] release_id,

    // STATUS EVENTS
    input logic [STATUS_W-1:0] status_set,     // CMPL_AVAIL is ignored
    input logic [PKT_ID_W-1:0] chan_frame_id,
    input logic [PKT_ID_W-1:0] vec_frame_id,
    input logic [PKT_ID_W-1:0] prior_frame_id,

    // READ-ONLY STATE
    input logic        [LEVEL_W-1:0] desc_level,
    input logic        [LEVEL_W-1:0] started_level,
    input logic        [LEVEL_W-1:0] cmpl_level,
    input bank_state_e [  BANKS-1:0] bank_state,
    input logic        [  BANKS-1:0] bank_squash,
    input logic        [  BANKS-1:0] bank_retained,
    input logic   [APB_DATA_W-1:0] chains,
    input cmpl_t                     cmpl_head,
    input logic                      cmpl_valid,

    output logic irq
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:2] ADDR_ID = 10'h000;
  localparam logic [APB_ADDR_W-1:2] ADDR_BUILD = 10'h001;
  localparam logic [APB_ADDR_W-1:2] ADDR_LEVELS = 10'h002;
  localparam logic [APB_ADDR_W-1:2] ADDR_CHAINS = 10'h003;
  localparam logic [APB_ADDR_W-1:2] ADDR_DESC0 = 10'h004;
  localparam logic [APB_ADDR_W-1:2] ADDR_DESC1 = 10'h005;
  localparam logic [APB_ADDR_W-1:2] ADDR_DESC2 = 10'h006;
  localparam logic [APB_ADDR_W-1:2] ADDR_PUSH = 10'h007;
  localparam logic [APB_ADDR_W-1:2] ADDR_STATUS = 10'h008;
  localparam logic [APB_ADDR_W-1:2] ADDR_IRQ_ENABLE = 10'h009;
  localparam logic [APB_ADDR_W-1:2] ADDR_FRAME_ID = 10'h00A;
  localparam logic [APB_ADDR_W-1:2] ADDR_REG_FLOOR = 10'h00C;
  localparam logic [APB_ADDR_W-1:2] ADDR_CONFIG = 10'h00D;
  localparam logic [APB_ADDR_W-1:2] ADDR_ABORT = 10'h00E;
  localparam logic [APB_ADDR_W-1:2] ADDR_RELEASE = 10'h00F;
  localparam logic [APB_ADDR_W-1:2] ADDR_CMPL0 = 10'h010;
  localparam logic [APB_ADDR_W-1:2] ADDR_CMPL1 = 10'h011;
  localparam logic [APB_ADDR_W-1:2] ADDR_CMPL2 = 10'h012;
  localparam logic [APB_ADDR_W-1:2] ADDR_CMPL_POP = 10'h013;

  // WRITABLE BITS AND RESET VALUES
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h474D_0102;
  localparam logic [APB_DATA_W-1:0] DESC0_BITS = 32'hFFFF_3FFF;
  localparam logic [APB_DATA_W-1:0] DESC1_BITS = 32'hFFFF_FFFF;
  localparam logic [APB_DATA_W-1:0] DESC2_BITS = 32'h0FFF_07FF;
  localparam logic [APB_DATA_W-1:0] FLOOR_RESET = 32'h0000_0400;
  localparam logic [ILL_SHIFT_W-1:0] ILL_SHIFT_RESET = 4'd10;
  localparam logic [STATUS_W-1:0] STICKY_BITS = STATUS_W'('1) & ~(STATUS_W'(1) << ST_CMPL_AVAIL);

  logic                  access;
  logic                  write_access;
  logic [APB_DATA_W-1:0] byte_mask;
  logic                  mapped;
  logic [APB_DATA_W-1:0] read_data;

  logic [APB_DATA_W-1:0] desc0;
  logic [APB_DATA_W-1:0] desc1;
  logic [APB_DATA_W-1:0] desc2;
  logic [  STATUS_W-1:0] status_sticky;
  logic [  STATUS_W-1:0] status;
  logic [  STATUS_W-1:0] irq_enable;
  logic [  PKT_ID_W-1:0] chan_frame_last;
  logic [  PKT_ID_W-1:0] vec_frame_last;
  logic [  PKT_ID_W-1:0] prior_frame_last;

  // HANDSHAKE
  always_ff @(posedge clk) begin
    if (!rst_n) pready <= 1'b0;
    else pready <= 1'b1;
  end

  assign access = psel && penable && pready;
  assign write_access = access && pwrite;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

  // DECODE
  always_comb begin
    unique case (paddr[APB_ADDR_W-1:2])
      ADDR_ID, ADDR_BUILD, ADDR_LEVELS, ADDR_CHAINS, ADDR_DESC0, ADDR_DESC1, ADDR_DESC2,
      ADDR_PUSH, ADDR_STATUS, ADDR_IRQ_ENABLE, ADDR_FRAME_ID, ADDR_REG_FLOOR, ADDR_CONFIG,
      ADDR_ABORT, ADDR_RELEASE, ADDR_CMPL0, ADDR_CMPL1, ADDR_CMPL2, ADDR_CMPL_POP:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  assign pslverr = access && !mapped;

  // STAGING AND CONFIGURATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc0      <= '0;
      desc1      <= '0;
      desc2      <= '0;
      reg_floor  <= FLOOR_RESET;
      ill_shift  <= ILL_SHIFT_RESET;
      irq_enable <= '0;
    end else if (write_access) begin
      unique case (paddr[APB_ADDR_W-1:2])
        ADDR_DESC0:
        desc0 <= (desc0 & ~(byte_mask & DESC0_BITS)) | (pwdata & byte_mask & DESC0_BITS);
        ADDR_DESC1:
        desc1 <= (desc1 & ~(byte_mask & DESC1_BITS)) | (pwdata & byte_mask & DESC1_BITS);
        ADDR_DESC2:
        desc2 <= (desc2 & ~(byte_mask & DESC2_BITS)) | (pwdata & byte_mask & DESC2_BITS);
        ADDR_REG_FLOOR: reg_floor <= (reg_floor & ~byte_mask) | (pwdata & byte_mask);
        ADDR_CONFIG: if (pstrb[0]) ill_shift <= pwdata[ILL_SHIFT_W-1:0];
        ADDR_IRQ_ENABLE:
        irq_enable <= (irq_enable & ~byte_mask[STATUS_W-1:0]) |
            (pwdata[STATUS_W-1:0] & byte_mask[STATUS_W-1:0]);
        default: ;
      endcase
    end
  end

  assign staged_desc.pkt_id = desc0[7:0];
  assign staged_desc.mode = mode_e'(desc0[8]);
  assign staged_desc.counter_hyp = desc0[9];
  assign staged_desc.keep = desc0[10];
  assign staged_desc.prior = desc0[11];
  assign staged_desc.repass = desc0[12];
  assign staged_desc.pair = desc0[13];
  assign staged_desc.source_id = desc1[31:24];
  assign staged_desc.num_streams = desc0[19:16];
  assign staged_desc.num_rx = desc0[23:20];
  assign staged_desc.llr_scale = desc0[31:24];
  assign staged_desc.qam = desc1[MAX_STREAMS*QAM_W-1:0];
  assign staged_desc.num_sc = desc2[SC_CNT_W-1:0];
  assign staged_desc.num_sym = desc2[16+:SYM_W];

  // COMMANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_cmd     <= 1'b0;
      abort_cmd    <= 1'b0;
      cmpl_pop_cmd <= 1'b0;
      release_cmd  <= 1'b0;
    end else begin
      push_cmd     <= write_access && (paddr[APB_ADDR_W-1:2] == ADDR_PUSH);
      abort_cmd    <= write_access && (paddr[APB_ADDR_W-1:2] == ADDR_ABORT);
      cmpl_pop_cmd <= write_access && (paddr[APB_ADDR_W-1:2] == ADDR_CMPL_POP);
      release_cmd  <= write_access && (paddr[APB_ADDR_W-1:2] == ADDR_RELEASE);
    end
  end

  always_ff @(posedge clk) begin
    if (write_access && (paddr[APB_ADDR_W-1:2] == ADDR_RELEASE)) release_id <= pwdata[PKT_ID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (write_access && (paddr[APB_ADDR_W-1:2] == ADDR_ABORT)) begin
      abort_id        <= pwdata[PKT_ID_W-1:0];
      abort_stage_det <= pwdata[8];
    end
  end

  // STATUS
  // A set event wins over a same-cycle write of one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_sticky    <= '0;
      chan_frame_last  <= '0;
      vec_frame_last   <= '0;
      prior_frame_last <= '0;
    end else begin
      if (write_access && (paddr[APB_ADDR_W-1:2] == ADDR_STATUS)) begin
        status_sticky <= ((status_sticky & ~(pwdata[STATUS_W-1:0] & byte_mask[STATUS_W-1:0])) |
                          status_set) & STICKY_BITS;
      end else begin
        status_sticky <= (status_sticky | status_set) & STICKY_BITS;
      end
      if (status_set[ST_CHAN_FRAME]) chan_frame_last <= chan_frame_id;
      if (status_set[ST_VEC_FRAME]) vec_frame_last <= vec_frame_id;
      if (status_set[ST_PRIOR_FRAME]) prior_frame_last <= prior_frame_id;
    end
  end

  always_comb begin
    status = status_sticky;
    status[ST_CMPL_AVAIL] = cmpl_valid;
  end
  assign irq = |(status & irq_enable);

  // READ DATA
  always_comb begin
    read_data = '0;
    unique case (paddr[APB_ADDR_W-1:2])
      ADDR_ID: read_data = ID_VALUE;
      ADDR_BUILD: begin
        read_data[3:0]   = 4'(NUM_RX);
        read_data[7:4]   = 4'(NUM_STREAMS);
        read_data[26:16] = 11'(MAX_SUBCARRIERS);
      end
      ADDR_LEVELS: begin
        read_data[3:0]   = desc_level;
        read_data[7:4]   = started_level;
        read_data[11:8]  = cmpl_level;
        read_data[17:16] = bank_state[0];
        read_data[19:18] = bank_state[1];
        read_data[21:20] = bank_squash;
        read_data[25:24] = bank_retained;
      end
      ADDR_CHAINS: read_data = chains;
      ADDR_DESC0: read_data = desc0;
      ADDR_DESC1: read_data = desc1;
      ADDR_DESC2: read_data = desc2;
      ADDR_STATUS: read_data[STATUS_W-1:0] = status;
      ADDR_IRQ_ENABLE: read_data[STATUS_W-1:0] = irq_enable;
      ADDR_FRAME_ID: read_data[23:0] = {prior_frame_last, vec_frame_last, chan_frame_last};
      ADDR_REG_FLOOR: read_data = reg_floor;
      ADDR_CONFIG: read_data[ILL_SHIFT_W-1:0] = ill_shift;
      ADDR_CMPL0: begin
        if (cmpl_valid) begin
          read_data[7:0]   = cmpl_head.pkt_id;
          read_data[9:8]   = cmpl_head.outcome;
          read_data[10]    = cmpl_head.retained;
          read_data[11]    = cmpl_head.repass;
          read_data[12]    = cmpl_head.prior_frame;
          read_data[26:16] = cmpl_head.ill_count;
          read_data[31]    = 1'b1;
        end
      end
      ADDR_CMPL1: if (cmpl_valid) read_data[22:0] = cmpl_head.records;
      ADDR_CMPL2: if (cmpl_valid) read_data[22:0] = cmpl_head.erasures;
      default: ;
    endcase
  end

  assign prdata = (access && !pwrite) ? read_data : '0;

  // verilator lint_off UNUSEDSIGNAL
  // pprot has no effect, and paddr[1:0] are ignored because every register is a whole word.
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
