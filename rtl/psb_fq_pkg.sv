// Types shared by the flash queue's submodules
package psb_fq_pkg;

  import psb_pkg::*;

  // Die slots are numbered {channel, die}, the pool window's order
  localparam int DIE_SLOT_W = CHAN_W + DIE_W;
  localparam int MAX_DIE_SLOTS = MAX_CHANNELS * MAX_DIES;
  localparam int POOL_LIST = 16;
  localparam int POOL_LIST_W = 4;
  localparam int POOL_COUNT_W = 5;
  localparam int RESERVES = 4;
  localparam int RESERVE_W = 2;
  localparam int MAX_RETARGETS = 3;
  localparam int RETARGET_W = 2;

  // Pool pages left, up to 64 dies of 16 blocks of 512 pages
  localparam int POOL_PAGES_W = 20;

  // Pool window word map
  localparam int WIN_COUNT_BASE = 1024;
  localparam int WIN_RESERVE_BASE = 1088;
  localparam int WIN_END = 1092;

  // Flash tags: programs carry the slot, reads add the top bit
  localparam int TAG_READ_BIT = FTAG_W - 1;

  typedef enum logic [1:0] {
    DS_EMPTY   = 2'd0,
    DS_REFILL  = 2'd1,
    DS_POOL    = 2'd2,
    DS_RESERVE = 2'd3
  } die_state_e;

  typedef struct packed {
    logic               valid;
    logic [CHAN_W-1:0]  chan;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
  } reserve_t;

  // In-flight table entry: enough to report the page and to send it again
  typedef struct packed {
    page_job_t          job;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
  } slot_entry_t;

  // Where a lane's next page goes
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic [DIE_SLOT_W-1:0] slot;
  } route_t;

  // One beat from a lane, with the page results on the last
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic [31:0]       crc;
    logic [SLOTS-1:0]  poison;
  } lane_beat_t;

  // Lowest set bit of a die mask, as an index. Isolating the bit with an
  // add keeps the 64-bit search off a priority chain.
  function automatic logic [DIE_SLOT_W-1:0] lowest_slot(logic [MAX_DIE_SLOTS-1:0] mask);
    logic [MAX_DIE_SLOTS-1:0] lowest;
    logic [   DIE_SLOT_W-1:0] index;
    lowest = mask & (~mask + 1'b1);
    index  = '0;
    for (int bit_index = 0; bit_index < MAX_DIE_SLOTS; bit_index++) begin
      index = index | (lowest[bit_index] ? DIE_SLOT_W'(bit_index) : '0);
    end
    return index;
  endfunction

endpackage
