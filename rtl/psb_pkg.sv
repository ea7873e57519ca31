// Shared sizes, formats and types of Pasubio-PLP
package psb_pkg;

  // Fixed sizes, the same in both builds
  localparam int TAGS = 1024;
  localparam int TAG_W = 10;
  localparam int CLASSES = 4;
  localparam int CLASS_W = 2;
  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int SHED_DOMAINS = 8;
  localparam int PG_LINES = 2;

  // Widest build, so every type below has one width
  localparam int MAX_ENTRIES = 8192;
  localparam int ENTRY_W = 13;
  localparam int ENTRY_CNT_W = ENTRY_W + 1;
  localparam int MAX_CHANNELS = 16;
  localparam int CHAN_W = 4;
  localparam int MAX_DIES = 4;
  localparam int DIE_W = 2;
  localparam int MAX_LANES = 2;
  localparam int LANE_W = 1;
  localparam int MAX_DECODERS = 2;
  localparam int DECODER_W = 1;
  localparam int MAX_PAGES = 2304;
  localparam int SEQ_W = 12;
  localparam int SEQ_CNT_W = SEQ_W + 1;
  localparam int BLOCK_W = 12;
  localparam int PAGE_W = 9;
  localparam int FTAG_W = 8;

  // read retry: levels 1 to RETRY_LEVELS are table offsets, 0 the default
  localparam int RETRY_LEVELS = 8;
  localparam int LEVEL_W = 4;
  localparam int OFFSET_W = 8;

  // Host-side fields
  localparam int HOST_TAG_W = 64;
  localparam int STAMP_W = 32;
  localparam int GEN_W = 32;

  // Page format
  localparam int BEAT_W = 64;
  localparam int BEAT_BYTES = 8;
  localparam int CHUNK_BYTES = 1024;
  localparam int CHUNKS = 16;
  localparam int CHUNK_BEATS = 128;
  localparam int PARITY_BEATS = 4;
  localparam int CODEWORD_BEATS = CHUNK_BEATS + PARITY_BEATS;
  localparam int PAYLOAD_BYTES = 16384;
  localparam int PAYLOAD_BEATS = 2048;
  localparam int SLOT_BYTES = 4096;
  localparam int SLOT_BEATS = 512;
  localparam int TRAILER_MSG_BEATS = 16;
  localparam int TRAILER_BEATS = 20;
  localparam int PAGE_BEATS = CHUNKS * CODEWORD_BEATS + TRAILER_BEATS;
  localparam int PAGE_BEAT_W = 12;
  localparam logic [31:0] PAGE_MAGIC = 32'h504C_5053;
  localparam logic [31:0] SEAL_MAGIC = 32'h4C41_4553;

  // BCH code, GF(2^14) with x^14 + x^10 + x^6 + x + 1, t = 16
  localparam int BCH_M = 14;
  localparam int BCH_T = 16;
  localparam int BCH_FIELD_POLY = 'h4443;
  localparam int BCH_PARITY_BITS = 224;
  localparam int CHUNK_MSG_BITS = 8192;
  localparam int TRAILER_MSG_BITS = 1024;

  // DRAM side
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int BURST_BYTES = 1024;
  localparam int MAX_READS = 16;
  localparam int JOURNAL_MAX_BYTES = 2 * 1024 * 1024;
  localparam int BITMAP_MAX_BYTES = 64 * 1024;

  // Seal payload layout in 64-bit words
  localparam int SEAL_WORD_HEADER = 0;
  localparam int SEAL_WORD_CRC = 8;
  localparam int SEAL_CRC_WORDS = MAX_PAGES / 2;
  localparam int SEAL_WORD_STATUS = SEAL_WORD_CRC + SEAL_CRC_WORDS;
  localparam int SEAL_STATUS_WORDS = MAX_ENTRIES * 2 / BEAT_W;
  localparam int SEAL_WORD_UNPLACED = SEAL_WORD_STATUS + SEAL_STATUS_WORDS;
  localparam int SEAL_UNPLACED_WORDS = MAX_PAGES / BEAT_W;
  localparam int SEAL_WORD_LINKS = SEAL_WORD_UNPLACED + SEAL_UNPLACED_WORDS;

  // Repeat-dump chain and tag pages
  localparam int CHAIN_LINKS = 4;
  localparam int TAG_ENTRIES_PER_PAGE = 1024;

  // Register file
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  typedef enum logic [3:0] {
    MODE_IDLE    = 4'd0,
    MODE_RESUME  = 4'd1,
    MODE_ARMED   = 4'd2,
    MODE_FENCE   = 4'd3,
    MODE_SHED    = 4'd4,
    MODE_QUIESCE = 4'd5,
    MODE_DRAIN   = 4'd6,
    MODE_JOURNAL = 4'd7,
    MODE_SEAL    = 4'd8,
    MODE_SEALED  = 4'd9
  } mode_e;

  typedef enum logic [7:0] {
    PT_NONE    = 8'd0,
    PT_DATA    = 8'd1,
    PT_JOURNAL = 8'd2,
    PT_BITMAP  = 8'd3,
    PT_SEAL    = 8'd4,
    PT_TAG     = 8'd5
  } page_type_e;

  // Seal codes, two bits an entry
  typedef enum logic [1:0] {
    ST_NOT_ACKED = 2'd0,
    ST_PERSISTED = 2'd1,
    ST_SKIPPED   = 2'd2,
    ST_POISONED  = 2'd3
  } entry_status_e;

  // ckpt's internal entry code adds pending to the seal codes, and an
  // inherited update that restores the code of the previous dump
  typedef enum logic [2:0] {
    ES_NOT_ACKED = 3'd0,
    ES_PERSISTED = 3'd1,
    ES_SKIPPED   = 3'd2,
    ES_POISONED  = 3'd3,
    ES_PENDING   = 3'd4,
    ES_INHERITED = 3'd5
  } entry_state_e;

  // How ckpt's freeze sweep treats the entry codes of the dump before
  typedef enum logic [1:0] {
    SWEEP_FRESH   = 2'd0,
    SWEEP_INHERIT = 2'd1,
    SWEEP_KEEP    = 2'd2
  } sweep_mode_e;

  typedef enum logic [1:0] {
    FLUSH_START = 2'd0,
    FLUSH_DONE  = 2'd1,
    FLUSH_ABORT = 2'd2
  } flush_op_e;

  typedef enum logic [1:0] {
    FOP_PROGRAM      = 2'd0,
    FOP_READ_PAGE    = 2'd1,
    FOP_READ_TRAILER = 2'd2
  } flash_op_e;

  // Where a lane's payload comes from
  typedef enum logic [2:0] {
    SRC_ENTRIES = 3'd0,
    SRC_JOURNAL = 3'd1,
    SRC_BITMAP  = 3'd2,
    SRC_SEAL    = 3'd3,
    SRC_TAGS    = 3'd4
  } payload_src_e;

  typedef struct packed {
    logic [CHAN_W-1:0]  chan;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
  } flash_addr_t;

  typedef struct packed {
    flash_op_e           op;
    logic [DIE_W-1:0]    die;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [FTAG_W-1:0]   tag;
    logic [OFFSET_W-1:0] read_offset;
  } flash_cmd_t;

  typedef struct packed {
    logic [FTAG_W-1:0] tag;
    logic              fail;
  } flash_sts_t;

  // Header fields of one page, as the lane formats them into the trailer
  typedef struct packed {
    logic [GEN_W-1:0]                 generation;
    logic [SEQ_W-1:0]                 seq;
    page_type_e                       ptype;
    logic [SLOTS-1:0]                 slot_valid;
    logic [31:0]                      offset;
    logic [31:0]                      valid_len;
    logic [SLOTS-1:0][HOST_TAG_W-1:0] host_tag;
    logic [SLOTS-1:0][ENTRY_W-1:0]    entry;
    logic [SLOTS-1:0][STAMP_W-1:0]    stamp;
  } page_hdr_t;

  // Entry record from the drain walker, marked by seq
  typedef struct packed {
    logic [ENTRY_W-1:0]    entry;
    logic [CLASS_W-1:0]    class_id;
    logic [HOST_TAG_W-1:0] host_tag;
    logic [STAMP_W-1:0]    stamp;
    logic                  dump;
    logic                  last;
  } entry_rec_t;

  // Page job from ckpt to fq. src_offset is the DRAM byte offset of the
  // payload (journal ring offset or bitmap offset), hdr.offset the offset
  // recorded on flash.
  typedef struct packed {
    page_hdr_t    hdr;
    payload_src_e src;
    logic [31:0]  src_offset;
  } page_job_t;

  // Lane read job from fq to rdma
  typedef struct packed {
    payload_src_e                  src;
    logic [SLOTS-1:0]              slot_valid;
    logic [SLOTS-1:0][ENTRY_W-1:0] entry;
    logic [31:0]                   src_offset;
    logic [31:0]                   valid_len;
  } read_job_t;

  // Page completion from fq to ckpt
  typedef struct packed {
    logic [SEQ_W-1:0]              seq;
    page_type_e                    ptype;
    logic                          placed;
    flash_addr_t                   addr;
    logic [31:0]                   crc;
    logic [SLOTS-1:0]              poison;
    logic [SLOTS-1:0]              slot_valid;
    logic [SLOTS-1:0][ENTRY_W-1:0] entry;
  } page_done_t;

  // Resume reads. A read's identity is its die, which has at most one read
  // outstanding in resume.
  typedef enum logic [1:0] {
    RK_TRAILER = 2'd0,
    RK_SEAL    = 2'd1,
    RK_PAGE    = 2'd2
  } read_kind_e;

  typedef struct packed {
    flash_addr_t         addr;
    read_kind_e          kind;
    logic [OFFSET_W-1:0] read_offset;
  } read_req_t;

  // owner of each codeword at a decoder input, in decoder order
  typedef struct packed {
    read_kind_e        kind;
    logic [CHAN_W-1:0] chan;
    logic [DIE_W-1:0]  die;
  } read_tag_t;

  // Commands from regs to seq
  typedef enum logic [1:0] {
    CMD_ARM     = 2'd0,
    CMD_RELEASE = 2'd1,
    CMD_RESUME  = 2'd2
  } cmd_e;

  typedef enum logic [2:0] {
    CMD_OK           = 3'd0,
    CMD_BAD_MODE     = 3'd1,
    CMD_BAD_CONFIG   = 3'd2,
    CMD_EMPTY_POOL   = 3'd3,
    CMD_POWER_NOT_OK = 3'd4,
    CMD_NOT_READY    = 3'd5
  } cmd_status_e;

  // Commands from seq to ckpt
  typedef enum logic [2:0] {
    CK_START       = 3'd0,
    CK_DRAIN_END   = 3'd1,
    CK_JOURNAL     = 3'd2,
    CK_JOURNAL_CUT = 3'd3,
    CK_SEAL        = 3'd4
  } ck_cmd_e;

  // Event bits, one pulse each, ORed at the top into the event log
  typedef enum int {
    EV_FAULT = 0,
    EV_RETURN = 1,
    EV_BOUNCE = 2,
    EV_STALE = 3,
    EV_SHED_TIMEOUT = 4,
    EV_QUIESCE_TIMEOUT = 5,
    EV_CLASS_CUT = 6,
    EV_DRAIN_TIMEOUT = 7,
    EV_JOURNAL_TIMEOUT = 8,
    EV_SEAL_TIMEOUT = 9,
    EV_SEALED = 10,
    EV_SEAL_FAIL = 11,
    EV_DRAM_ERROR = 12,
    EV_PROG_FAIL = 13,
    EV_DIE_RETIRED = 14,
    EV_POOL_EXHAUSTED = 15,
    EV_HOST_PROTOCOL = 16,
    EV_FLUSH_PROTOCOL = 17,
    EV_CMD_REFUSED = 18,
    EV_RESUME_DONE = 19,
    EV_RESUME_STOPPED = 20,
    EV_HEALTH_DONE = 21,
    EV_HEALTH_DISCARD = 22,
    EV_HEALTH_ALARM = 23,
    EV_REPEAT_DUMP = 24,
    EV_JOURNAL_TRUNC = 25,
    EV_PAGE_UNPLACED = 26,
    EV_REPEAT_REFUSED = 27,
    EV_RETRY_FAIL = 28
  } event_e;
  localparam int EVENTS = 32;
  localparam int LISTED_EVENTS = EV_RETRY_FAIL + 1;
  localparam int EVENT_CODE_W = 5;
  localparam int LOG_TIME_W = 32;

  // Event log entry, as firmware pops it
  typedef struct packed {
    logic [EVENT_CODE_W-1:0] code;
    mode_e                   mode;
    logic [LOG_TIME_W-1:0]   stamp;
    logic [APB_DATA_W-1:0]   arg;
  } log_entry_t;

  // Configuration held by regs, read by every unit
  typedef struct packed {
    // power monitor
    logic [PG_LINES-1:0]                 pg_enable;
    logic [15:0]                         fault_window;
    logic [15:0]                         debounce_window;
    logic [3:0]                          iir_shift;
    logic [11:0]                         v_dropout;
    logic [15:0]                         cap_coeff;
    logic [15:0]                         stale_timeout;
    logic [31:0]                         health_interval;
    logic [15:0]                         health_pulse;
    logic [15:0]                         health_settle;
    logic [15:0]                         health_current;
    logic [15:0]                         cap_min;
    logic [15:0]                         cap_max;
    logic [15:0]                         cap_alarm;
    // sequencer
    logic [31:0]                         shed_budget;
    logic [31:0]                         quiesce_budget;
    logic [31:0]                         drain_budget;
    logic [31:0]                         journal_budget;
    logic [31:0]                         seal_budget;
    logic [SHED_DOMAINS-1:0]             shed_mask;
    logic [31:0]                         energy_per_entry;
    logic [31:0]                         energy_reserve;
    logic [GEN_W-1:0]                    generation;
    // flash geometry
    logic [MAX_CHANNELS-1:0]             chan_enable;
    logic [2:0]                          dies;
    logic [PAGE_W:0]                     pages_per_block;
    // DRAM ranges
    logic [AXI_ADDR_W-1:0]               cache_base;
    logic [AXI_ADDR_W-1:0]               journal_base;
    logic [31:0]                         journal_size;
    logic [31:0]                         journal_start;
    logic [31:0]                         journal_end;
    logic                                journal_full;
    logic [AXI_ADDR_W-1:0]               bitmap_base;
    logic [31:0]                         bitmap_len;
    // resume
    logic [GEN_W-1:0]                    gen_min;
    logic [GEN_W-1:0]                    gen_max;
    logic [8:0]                          scan_count;
    logic [LEVEL_W-1:0]                  retry_count;
    logic [RETRY_LEVELS:1][OFFSET_W-1:0] retry_offset;
  } cfg_t;

endpackage
