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
  localparam int COUNTERS = 10;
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
    CNT_CHUNK_FAIL  = 7,
    CNT_RETRIED     = 8,
    CNT_RECOVERED   = 9
  } counter_e;

  // one walk record and one fetch slot for each die
  localparam int PLACE_W = CHAN_W + DIE_W;
  localparam int PLACES = MAX_CHANNELS * MAX_DIES;

  // scan position of a page: scan list entry, then page
  typedef struct packed {
    logic [LIST_INDEX_W-1:0] entry;
    logic [PAGE_W-1:0]       page;
  } position_t;

  // chain links of the last seal read
  localparam int LINK_IW = $clog2(CHAIN_LINKS);
  localparam int LINK_COUNT_W = LINK_IW + 1;

  typedef struct packed {
    logic [LINK_COUNT_W-1:0]           count;
    logic [CHAIN_LINKS-1:0][SEQ_W-1:0] first;
    logic [CHAIN_LINKS-1:0][GEN_W-1:0] generation;
  } links_t;

  // verdict of one read, from the checker of its decoder
  typedef struct packed {
    read_kind_e           kind;
    logic [PLACE_W-1:0]   place;
    logic                 erased;
    logic                 trailer_fail;
    logic                 header_ok;
    logic                 range_ok;
    logic [GEN_W-1:0]     generation;
    logic [SEQ_W-1:0]     seq;
    logic [7:0]           page_type;
    logic [4:0]           chunk_fails;
    logic                 crc_match;
    logic [31:0]          crc;
    logic                 seal_ok;
    logic [SEQ_W-1:0]     pages;
    logic [SEQ_CNT_W-1:0] unplaced;
    logic                 link_match;
    logic                 link_earlier;
  } verdict_t;

  // page table entry; the window shows all but the scan position
  typedef struct packed {
    logic               valid;
    logic [2:0]         ptype;
    logic               earlier;
    flash_addr_t        addr;
    position_t          position;
    logic [LEVEL_W-1:0] level;
  } manifest_entry_t;

  // Order of levels of one read: the start level, then level 0, then 1 to K
  // without the start. A read's levels have run out once the next one is
  // above K.
  function automatic logic [LEVEL_W-1:0] next_level(logic [LEVEL_W-1:0] level,
                                                    logic [LEVEL_W-1:0] start);
    logic [LEVEL_W-1:0] step;
    if (level == start && start != '0) return '0;
    step = level + 1'b1;
    if (step == start) step = step + 1'b1;
    return step;
  endfunction

endpackage
