// Memories of the resume engine and the scan window onto them. The scan list
// and the manifest each sit in one single-port RAM that firmware and the scan
// share, with the window first. Each manifest entry also keeps the scan
// position of its copy, which only fetch sees, and the level it decoded at,
// which the window shows with that level's offset. The seal's page CRC list
// and not-placed bits are written from the seal stream into one of two banks
// and read by sequence number in pass 2, the CRCs by fetch and the not-placed
// bits by the scan.
module psb_resume_table
  import psb_pkg::*;
  import psb_resume_pkg::*;
#(
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter  int MAX_PAGES       = 768,
    /* verilator lint_on VARHIDDEN */
    localparam int CRC_WORDS       = MAX_PAGES / 2,
    localparam int CRC_ADDR_W      = $clog2(CRC_WORDS),
    localparam int UNPLACED_WORDS  = (MAX_PAGES + BEAT_W - 1) / BEAT_W,
    localparam int UNPLACED_ADDR_W = (UNPLACED_WORDS > 1) ? $clog2(UNPLACED_WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_busy,
    input logic [SEQ_CNT_W-1:0] i_pages,

    // retry table of the last RESUME, for the level words
    input logic [RETRY_LEVELS:1][OFFSET_W-1:0] i_retry_offset,

    // scan window
    input  logic                  i_win_valid,
    output logic                  o_win_ready,
    input  logic                  i_win_write,
    input  logic [APB_ADDR_W-1:0] i_win_addr,
    // only the scan list fields of a write are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_win_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_win_rvalid,
    output logic [APB_DATA_W-1:0] o_win_rdata,

    // scan list, entry out the cycle after the grant
    input  logic                    i_list_read,
    input  logic [LIST_INDEX_W-1:0] i_list_index,
    output logic                    o_list_grant,
    output logic [      CHAN_W-1:0] o_list_chan,
    output logic [       DIE_W-1:0] o_list_die,
    output logic [     BLOCK_W-1:0] o_list_block,

    // seal records, in the bank of the copy being read or used
    input logic                       i_seal_bank,
    input logic                       i_crc_we,
    input logic [     CRC_ADDR_W-1:0] i_crc_addr,
    input logic [         BEAT_W-1:0] i_crc_data,
    input logic                       i_unplaced_we,
    input logic [UNPLACED_ADDR_W-1:0] i_unplaced_addr,
    input logic [         BEAT_W-1:0] i_unplaced_data,

    // page table clear and the seal entry
    input  logic                      i_clear,
    input  logic        [  SEQ_W-1:0] i_clear_count,
    output logic                      o_clear_busy,
    input  logic                      i_record,
    input  logic        [  SEQ_W-1:0] i_record_seq,
    input  logic        [        2:0] i_record_type,
    input  logic                      i_record_earlier,
    input  flash_addr_t               i_record_addr,
    input  logic        [LEVEL_W-1:0] i_record_level,

    // not-placed lookup of the scan, bit out the cycle after
    input  logic             i_lookup,
    input  logic [SEQ_W-1:0] i_lookup_seq,
    output logic             o_unplaced,

    // seal CRC of a page for fetch, out the cycle after
    input  logic             i_crc_read,
    input  logic [SEQ_W-1:0] i_crc_seq,
    output logic [     31:0] o_crc,

    // page table read-modify-write of fetch, entry out the cycle after a read
    input  logic                        i_page_read,
    input  logic                        i_page_write,
    input  logic            [SEQ_W-1:0] i_page_seq,
    input  manifest_entry_t             i_page_entry,
    output manifest_entry_t             o_page_entry
);

  localparam int LIST_W = CHAN_W + DIE_W + BLOCK_W;
  localparam int MANIFEST_W = $bits(manifest_entry_t);
  localparam int MANIFEST_ADDR_W = $clog2(MAX_PAGES);
  localparam int MANIFEST_BASE = 4096;
  localparam int LEVEL_BASE = 1024;
  localparam int LEVEL_OFFSET_LSB = 8;

  typedef enum logic [1:0] {
    WIN_ZERO,
    WIN_LIST,
    WIN_MANIFEST,
    WIN_LEVEL
  } win_kind_e;

  // window pipeline
  logic                                  win_request_r;
  logic                                  win_write_r;
  logic            [     APB_ADDR_W-1:0] win_addr_r;
  logic            [         LIST_W-1:0] win_wdata_r;
  logic                                  win_busy_r;
  logic                                  win_read_r;
  win_kind_e                             win_kind_r;
  win_kind_e                             win_kind;
  logic                                  win_rvalid_r;
  logic            [     APB_DATA_W-1:0] win_rdata_r;
  logic            [     APB_DATA_W-1:0] win_rdata;
  logic                                  win_list;
  logic                                  win_manifest;
  logic                                  win_level;
  logic            [     APB_ADDR_W-1:0] manifest_index;
  logic            [     APB_ADDR_W-1:0] level_index;
  logic            [       OFFSET_W-1:0] offset_of         [RETRY_LEVELS+1];

  // scan list RAM
  logic                                  list_en;
  logic                                  list_we;
  logic            [   LIST_INDEX_W-1:0] list_addr;
  logic            [         LIST_W-1:0] list_wdata;
  logic            [         LIST_W-1:0] list_rdata;

  // manifest RAM
  logic                                  manifest_en;
  logic                                  manifest_we;
  logic            [MANIFEST_ADDR_W-1:0] manifest_addr;
  manifest_entry_t                       manifest_wdata;
  manifest_entry_t                       manifest_rdata;
  logic                                  clear_r;
  logic            [          SEQ_W-1:0] clear_index_r;
  logic            [          SEQ_W-1:0] clear_count_r;

  // seal records
  logic                                  crc_en;
  logic            [     CRC_ADDR_W-1:0] crc_addr;
  logic            [         BEAT_W-1:0] crc_rdata;
  logic                                  unplaced_en;
  logic            [UNPLACED_ADDR_W-1:0] unplaced_addr;
  logic            [MANIFEST_ADDR_W-1:0] manifest_win_addr;
  logic            [         BEAT_W-1:0] unplaced_rdata;
  logic            [                5:0] lookup_bit_r;
  logic                                  crc_high_r;

  // Window requests
  // A request is taken only when the previous one has been answered, and the
  // answer comes three cycles after the request was taken.
  assign o_win_ready = i_rst_n && !win_request_r && !win_read_r && !win_rvalid_r;
  assign manifest_index = win_addr_r - APB_ADDR_W'(MANIFEST_BASE);
  assign level_index = win_addr_r - APB_ADDR_W'(LEVEL_BASE);
  assign win_list = (win_addr_r < APB_ADDR_W'(LIST_ENTRIES));
  assign win_manifest = (win_addr_r >= APB_ADDR_W'(MANIFEST_BASE)) &&
      (manifest_index < APB_ADDR_W'(MAX_PAGES)) && (manifest_index < APB_ADDR_W'(i_pages));
  assign win_level = (win_addr_r >= APB_ADDR_W'(LEVEL_BASE)) &&
      (level_index < APB_ADDR_W'(MAX_PAGES)) && (level_index < APB_ADDR_W'(i_pages));
  assign manifest_win_addr = MANIFEST_ADDR_W'(win_manifest ? manifest_index : level_index);

  always_comb begin
    win_kind = WIN_ZERO;
    if (win_list && !win_write_r) win_kind = WIN_LIST;
    if (win_manifest && !win_write_r && !win_busy_r) win_kind = WIN_MANIFEST;
    if (win_level && !win_write_r && !win_busy_r) win_kind = WIN_LEVEL;
  end

  // A cleared entry holds level 0, whose offset is 0, so its word reads zero.
  always_comb begin
    offset_of[0] = '0;
    for (int level = 1; level <= RETRY_LEVELS; level++) begin
      offset_of[level] = i_retry_offset[level];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_valid && o_win_ready) begin
      win_write_r <= i_win_write;
      win_addr_r  <= i_win_addr;
      win_wdata_r <= {i_win_wdata[19:16], i_win_wdata[13:12], i_win_wdata[11:0]};
      win_busy_r  <= i_busy;
    end
    if (win_request_r) begin
      win_kind_r <= win_kind;
    end
  end

  always_comb begin
    win_rdata = '0;
    unique case (win_kind_r)
      WIN_LIST: begin
        win_rdata[19:16] = list_rdata[LIST_W-1-:CHAN_W];
        win_rdata[13:12] = list_rdata[BLOCK_W+:DIE_W];
        win_rdata[11:0]  = list_rdata[BLOCK_W-1:0];
      end
      WIN_MANIFEST: begin
        win_rdata[31]    = manifest_rdata.valid;
        win_rdata[30:28] = manifest_rdata.ptype;
        win_rdata[27]    = manifest_rdata.earlier;
        win_rdata[26:0]  = manifest_rdata.addr;
      end
      WIN_LEVEL: begin
        win_rdata[LEVEL_W-1:0] = manifest_rdata.level;
        win_rdata[LEVEL_OFFSET_LSB+:OFFSET_W] = offset_of[manifest_rdata.level];
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (win_read_r) begin
      win_rdata_r <= win_rdata;
    end
  end

  assign o_win_rvalid = i_rst_n && win_rvalid_r;
  assign o_win_rdata  = win_rdata_r;

  // Scan list
  // Writes while a scan runs are answered but dropped.
  assign o_list_grant = !(win_request_r && win_list);

  always_comb begin
    list_en    = i_list_read;
    list_we    = 1'b0;
    list_addr  = i_list_index;
    list_wdata = win_wdata_r;
    if (win_request_r && win_list) begin
      list_en   = !win_write_r || !win_busy_r;
      list_we   = win_write_r;
      list_addr = win_addr_r[LIST_INDEX_W-1:0];
    end
  end

  psb_ram_sp #(
      .WIDTH(LIST_W),
      .DEPTH(LIST_ENTRIES)
  ) u_list (
      .i_clk  (i_clk),
      .i_en   (list_en),
      .i_we   (list_we),
      .i_addr (list_addr),
      .i_wdata(list_wdata),
      .o_rdata(list_rdata)
  );

  assign o_list_chan  = list_rdata[LIST_W-1-:CHAN_W];
  assign o_list_die   = list_rdata[BLOCK_W+:DIE_W];
  assign o_list_block = list_rdata[BLOCK_W-1:0];

  // Manifest
  // The scan touches the manifest only while busy and the window only while
  // idle, so they never meet on the port. The clear sweep zeroes entries
  // 0 to N-1 of the candidate before its pass 2. The seal entry goes in at
  // position 0, which no page of the chain shares with it.
  always_comb begin
    manifest_en    = 1'b0;
    manifest_we    = 1'b0;
    manifest_addr  = MANIFEST_ADDR_W'(i_page_seq);
    manifest_wdata = i_page_entry;
    if (win_request_r && win_kind inside {WIN_MANIFEST, WIN_LEVEL}) begin
      manifest_en   = 1'b1;
      manifest_addr = manifest_win_addr;
    end else if (clear_r) begin
      manifest_en    = 1'b1;
      manifest_we    = 1'b1;
      manifest_addr  = MANIFEST_ADDR_W'(clear_index_r);
      manifest_wdata = '0;
    end else if (i_record) begin
      manifest_en = 1'b1;
      manifest_we = 1'b1;
      manifest_addr = MANIFEST_ADDR_W'(i_record_seq);
      manifest_wdata = '{
          valid: 1'b1,
          ptype: i_record_type,
          earlier: i_record_earlier,
          addr: i_record_addr,
          position: '0,
          level: i_record_level
      };
    end else if (i_page_read || i_page_write) begin
      manifest_en = 1'b1;
      manifest_we = i_page_write;
    end
  end

  psb_ram_sp #(
      .WIDTH(MANIFEST_W),
      .DEPTH(MAX_PAGES)
  ) u_manifest (
      .i_clk  (i_clk),
      .i_en   (manifest_en),
      .i_we   (manifest_we),
      .i_addr (manifest_addr),
      .i_wdata(manifest_wdata),
      .o_rdata(manifest_rdata)
  );

  assign o_clear_busy = clear_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      clear_count_r <= i_clear_count;
    end
    if (i_clear) begin
      clear_index_r <= '0;
    end else if (clear_r) begin
      clear_index_r <= clear_index_r + 1'b1;
    end
  end

  assign o_page_entry = manifest_rdata;

  // Page CRC list, two pages a word as in the seal payload. A seal copy
  // that passes at a shifted level is kept while the check reads on, so its
  // records need a bank that the next copy does not write.
  assign crc_en = i_crc_we || i_crc_read;
  assign crc_addr = i_crc_we ? i_crc_addr : CRC_ADDR_W'(i_crc_seq >> 1);

  psb_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * CRC_WORDS)
  ) u_crc (
      .i_clk  (i_clk),
      .i_en   (crc_en),
      .i_we   (i_crc_we),
      .i_addr ({crc_addr, i_seal_bank}),
      .i_wdata(i_crc_data),
      .o_rdata(crc_rdata)
  );

  // Not-placed bits, 64 pages a word
  assign unplaced_en = i_unplaced_we || i_lookup;
  assign unplaced_addr = i_unplaced_we ? i_unplaced_addr : UNPLACED_ADDR_W'(i_lookup_seq >> $clog2(
      BEAT_W
  ));

  psb_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * UNPLACED_WORDS)
  ) u_unplaced (
      .i_clk  (i_clk),
      .i_en   (unplaced_en),
      .i_we   (i_unplaced_we),
      .i_addr ({unplaced_addr, i_seal_bank}),
      .i_wdata(i_unplaced_data),
      .o_rdata(unplaced_rdata)
  );

  // Lookup results
  always_ff @(posedge i_clk) begin
    if (i_lookup) begin
      lookup_bit_r <= i_lookup_seq[5:0];
    end
    if (i_crc_read) begin
      crc_high_r <= i_crc_seq[0];
    end
  end

  assign o_unplaced = unplaced_rdata[lookup_bit_r];
  assign o_crc      = crc_high_r ? crc_rdata[63:32] : crc_rdata[31:0];

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_request_r <= 1'b0;
      win_read_r    <= 1'b0;
      win_rvalid_r  <= 1'b0;
      clear_r       <= 1'b0;
    end else begin
      win_request_r <= i_win_valid && o_win_ready;
      win_read_r    <= win_request_r;
      win_rvalid_r  <= win_read_r;
      if (i_clear) begin
        clear_r <= (i_clear_count != '0);
      end else if (clear_r && (clear_index_r == clear_count_r - 1'b1)) begin
        clear_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_win_ready && !o_win_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_resume_table window handshake active in reset");

  property p_answer_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_win_valid && o_win_ready |-> ##3 o_win_rvalid;
  endproperty
  a_answer_once :
  assert property (p_answer_once)
  else $error("psb_resume_table window request not answered in time");

  property p_manifest_port;
    @(posedge i_clk) disable iff (!i_rst_n) (win_request_r && win_kind inside {WIN_MANIFEST, WIN_LEVEL}) |->
        !clear_r && !i_record && !i_page_read && !i_page_write;
  endproperty
  a_manifest_port :
  assert property (p_manifest_port)
  else $error("psb_resume_table window and scan met on the manifest port");

  // one page table operation a cycle on each RAM
  property p_manifest_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {clear_r, i_clear, i_record, i_page_read, i_page_write}
    );
  endproperty
  a_manifest_one_op :
  assert property (p_manifest_one_op)
  else $error("psb_resume_table overlapping page table operations");

  property p_crc_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_crc_we && i_crc_read);
  endproperty
  a_crc_one_op :
  assert property (p_crc_one_op)
  else $error("psb_resume_table seal CRC written during a fetch lookup");

  property p_unplaced_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_unplaced_we && i_lookup);
  endproperty
  a_unplaced_one_op :
  assert property (p_unplaced_one_op)
  else $error("psb_resume_table not-placed bits written during a lookup");

  property p_clear_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> (32'(i_clear_count) < MAX_PAGES);
  endproperty
  a_clear_in_range :
  assert property (p_clear_in_range)
  else $error("psb_resume_table clear beyond the page table");

  // a bank holds the records of one copy, so it does not move while written
  property p_bank_steady;
    @(posedge i_clk) disable iff (!i_rst_n) i_crc_we || i_unplaced_we |=>
        !(i_crc_we || i_unplaced_we) || $stable(
        i_seal_bank
    );
  endproperty
  a_bank_steady :
  assert property (p_bank_steady)
  else $error("psb_resume_table seal bank moved while a copy was written");

  property p_seq_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_record -> 32'(i_record_seq) < MAX_PAGES) &&
        (i_page_read || i_page_write -> 32'(i_page_seq) < MAX_PAGES) &&
        (i_crc_read -> 32'(i_crc_seq) < MAX_PAGES) && (i_lookup -> 32'(i_lookup_seq) < MAX_PAGES);
  endproperty
  a_seq_in_range :
  assert property (p_seq_in_range)
  else $error("psb_resume_table sequence number beyond the page table");
`endif

endmodule
