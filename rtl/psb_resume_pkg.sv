// Types and sizes shared by the resume engine's submodules
package psb_resume_pkg;

  import psb_pkg::*;

  // scan list and seal copies
  localparam int LIST_ENTRIES = 256;
  localparam int LIST_INDEX_W = 8;
  localparam int LIST_COUNT_W = LIST_INDEX_W + 1;
  localparam int PAGE_COUNT_W = PAGE_W + 1;
  localparam int COPIES = 4;
  localparam int COPY_W = 3;

  // trailers in one pass can reach 256 blocks of 512 pages
  localparam int TALLY_W = LIST_COUNT_W + PAGE_COUNT_W;

  // result counters
  localparam int COUNTERS = 8;
  localparam int COUNTER_W = 16;

  typedef enum logic [1:0] {
    RESULT_NONE    = 2'd0,
    RESULT_VALID   = 2'd1,
    RESULT_INVALID = 2'd2,
    RESULT_STOPPED = 2'd3
  } result_e;

  typedef enum int {
    CNT_ERASED      = 0,
    CNT_UNCORRECTED = 1,
    CNT_HEADER      = 2,
    CNT_RANGE       = 3,
    CNT_STALE       = 4,
    CNT_CONFLICT    = 5,
    CNT_SEAL_FAIL   = 6,
    CNT_CHUNK_FAIL  = 7
  } counter_e;

endpackage
