// Page contents and records shared by the flash queue testbench
package psb_fq_tb_pkg;
  import psb_pkg::*;

  localparam int TRAILER_FIRST = PAGE_BEATS - TRAILER_BEATS;
  localparam logic [7:0] BEAT_MARK = 8'h5A;
  localparam logic [BEAT_W-1:0] ERASED_BEAT = '1;
  localparam int MAX_ATTEMPTS = 4;

  // What a page holds after its program
  typedef enum int {
    FILL_GOOD,
    FILL_ERASED,
    FILL_DAMAGED
  } fill_e;

  // States of a page job, as the testbench sees it
  typedef enum int {
    JOB_WAITING,
    JOB_FLYING,
    JOB_RETARGET,
    JOB_PLACED,
    JOB_GAVE_UP,
    JOB_NO_SPACE
  } job_state_e;

  typedef struct {
    int die;
    int addr;
    int seq;
    int attempt;
    int beats;
    bit known;
    bit bad;
  } program_t;

  typedef struct {
    int     die;
    int     addr;
    bit     trailer_only;
    int     tag;
    longint ready_cycle;
    int     beat;
  } read_op_t;

  typedef struct {
    int tag;
    bit fail;
    int die;
    bit is_read;
  } status_t;

  typedef struct {
    int         addr;
    read_kind_e kind;
    int         beat;
    int         request;
  } stream_t;

  typedef struct {
    int         addr;
    read_kind_e kind;
    int         request;
  } read_pending_t;

  typedef struct {
    int seq;
    int attempt;
  } lane_page_t;

  function automatic logic [31:0] mix(logic [31:0] value);
    value ^= value >> 16;
    value *= 32'h7FEB_352D;
    value ^= value >> 15;
    value *= 32'h846C_A68B;
    value ^= value >> 16;
    return value;
  endfunction

  // Beat index sits in the beat so a dropped, repeated or interleaved beat
  // shows up on the channel where it happens.
  function automatic logic [BEAT_W-1:0] page_beat(int seq, int attempt, int index);
    logic [31:0] hash;
    hash = mix({seq[11:0], attempt[3:0], index[11:0], 4'h3});
    return {BEAT_MARK, attempt[3:0], seq[11:0], index[11:0], hash[27:0]};
  endfunction

  function automatic logic [31:0] page_crc(int seq, int attempt);
    return mix({8'hC3, seq[11:0], attempt[3:0], 8'h11});
  endfunction

  function automatic logic [SLOTS-1:0] page_poison(int seq, int attempt);
    logic [31:0] hash;
    hash = mix({8'h90, seq[11:0], attempt[3:0], 8'h27});
    return hash[7:6] == 2'b00 ? hash[SLOTS-1:0] : '0;
  endfunction

  // A damaged page keeps its trailer and loses one bit in every payload beat
  function automatic logic [BEAT_W-1:0] stored_beat(fill_e fill, int seq, int attempt, int index);
    case (fill)
      FILL_ERASED: return ERASED_BEAT;
      FILL_DAMAGED:
      return index < TRAILER_FIRST ? page_beat(
          seq, attempt, index
      ) ^ (64'd1 << (index % 64)) : page_beat(
          seq, attempt, index
      );
      default: return page_beat(seq, attempt, index);
    endcase
  endfunction

  function automatic int addr_key(int chan, int die, int block, int page);
    flash_addr_t addr;
    addr.chan  = CHAN_W'(chan);
    addr.die   = DIE_W'(die);
    addr.block = BLOCK_W'(block);
    addr.page  = PAGE_W'(page);
    return int'(addr);
  endfunction

  function automatic string addr_text(int key);
    flash_addr_t addr;
    addr = flash_addr_t'(key);
    return $sformatf("c%0d d%0d b%0d p%0d", addr.chan, addr.die, addr.block, addr.page);
  endfunction

  function automatic read_job_t read_job_of(page_job_t job);
    read_job_t expected;
    expected.src        = job.src;
    expected.slot_valid = job.hdr.slot_valid;
    expected.entry      = job.hdr.entry;
    expected.src_offset = job.src_offset;
    expected.valid_len  = job.hdr.valid_len;
    return expected;
  endfunction

endpackage
