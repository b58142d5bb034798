// Status bits and queue widths shared by the job control modules.
package gmd_job_pkg;

  localparam int unsigned LEVEL_W = 4;  // queue levels 0 to 8
  localparam int unsigned ENTRY_W = 3;  // index into an 8-entry queue
  localparam int unsigned COUNT_W = gmd_pkg::SYM_W + gmd_pkg::SC_CNT_W;  // records per packet
  localparam int unsigned DRSD_MAX_STREAMS = 4;  // layers of the permuted Cholesky factor

  // CHAIN SLOTS
  localparam int unsigned SLOT_W = 1;  // index of one of the two chain slots
  localparam int unsigned QUEUED_W = 5;  // passes pushed and not taken, 0 to 16
  localparam int unsigned RUNNING_W = 2;

  // Chain membership of a queued pass
  typedef struct packed {
    logic              member;
    logic [SLOT_W-1:0] slot;
  } link_t;

  // STATUS BITS
  localparam int unsigned STATUS_W = 13;
  localparam int unsigned ST_DESC_ERR = 0;
  localparam int unsigned ST_OVERFLOW = 1;
  localparam int unsigned ST_ABORT_MISS = 2;
  localparam int unsigned ST_ABORTED = 3;
  localparam int unsigned ST_CHAN_FRAME = 4;
  localparam int unsigned ST_VEC_FRAME = 5;
  localparam int unsigned ST_ILL = 6;
  localparam int unsigned ST_CMPL_AVAIL = 7;  // level, not sticky
  localparam int unsigned ST_PRIOR_FRAME = 8;
  localparam int unsigned ST_CHAIN_ERR = 9;
  localparam int unsigned ST_RELEASED = 10;
  localparam int unsigned ST_RELEASE_MISS = 11;
  localparam int unsigned ST_CHAIN_CLOSED = 12;

endpackage
