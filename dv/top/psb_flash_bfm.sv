// Flash channel model: command queue, dies with program and read time, page store
module psb_flash_bfm
  import psb_pkg::*;
  import psb_model_pkg::*;
  import psb_tb_pkg::*;
#(
    parameter int CHAN = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  flash_cmd_t        i_cmd,
    output logic              o_sts_valid,
    input  logic              i_sts_ready,
    output flash_sts_t        o_sts,
    input  logic              i_fw_tvalid,
    output logic              o_fw_tready,
    input  logic       [63:0] i_fw_tdata,
    input  logic              i_fw_tlast,
    output logic              o_fr_tvalid,
    input  logic              i_fr_tready,
    output logic       [63:0] o_fr_tdata,
    output logic              o_fr_tlast
);

  typedef struct {
    bit [26:0]         addr;
    bit [7:0]          tag;
    bit                trailer_only;
    bit [OFFSET_W-1:0] offset;
    longint            ready_at;
  } read_op_t;

  typedef struct {
    bit [7:0] tag;
    bit       fail;
    int       die;
    int       prog;
    longint   due;
  } status_t;

  bit die_busy[MAX_DIES];
  int die_prog[MAX_DIES];
  longint die_done_at[MAX_DIES];
  beat_t die_data[MAX_DIES][];

  int waiting_data[$];
  beat_t incoming[$];
  beat_t early_pages[$][];
  longint unsigned early_first_cycles[$];
  longint unsigned incoming_first_cycle;
  read_op_t reads[$];
  status_t statuses[$];

  beat_t read_beats[];
  int read_pos;

  // Page buffers of the functions below. They sit here rather than in the
  // functions because the simulator inlines the functions into the clocked
  // block and would construct every local array in every cycle.
  beat_t page_buffer[];
  beat_t page_copy[];
  bit reading;
  bit [7:0] read_tag;
  int read_die;
  int outstanding_here;
  tb_random stream = new($sformatf("flash %0d", CHAN));

  // Fail decision for a program that finished on this channel
  function automatic bit program_fails(int die, output fail_mode_e mode);
    bit [31:0] generation;
    int seq;
    int ptype;
    mode = FAIL_ERASED;
    if (die_data[die][2112][31:0] == PAGE_MAGIC) begin
      generation = die_data[die][2112][63:32];
      seq = die_data[die][2113][11:0];
      ptype = die_data[die][2113][23:16];
      foreach (fail_rules[index]) begin
        if (fail_rules[index].count == 0) continue;
        if (fail_rules[index].generation != generation || fail_rules[index].ptype != ptype)
          continue;
        if (fail_rules[index].seq >= 0 && fail_rules[index].seq != seq) continue;
        fail_rules[index].count--;
        mode = fail_rules[index].mode;
        return 1;
      end
    end
    if (fail_random_pct > 0 && stream.percent() < fail_random_pct) begin
      mode = fail_mode_e'(stream.range(2, 0));
      return 1;
    end
    return 0;
  endfunction

  // Leave what a failed program might: nothing, a page whose trailer still
  // decodes but whose payload does not, noise, or the page with shifted
  // levels
  function automatic void leave_failed(bit [26:0] addr, int die, input fail_mode_e mode);
    int chunk;
    if (mode == FAIL_ERASED) return;
    page_copy = die_data[die];
    if (mode == FAIL_SHIFTED) begin
      store.set_drift(addr, fail_shift_center, fail_shift_width);
    end else if (mode == FAIL_DAMAGED) begin
      chunk = stream.range(CHUNKS - 1, 0);
      for (int flip = 0; flip < 64; flip++) begin
        int position;
        position = stream.range(CHUNK_BEATS * 64 - 1, 0);
        page_copy[chunk*CODEWORD_BEATS+position/64][position%64] ^= 1'b1;
      end
    end else begin
      foreach (page_copy[index]) page_copy[index] = {stream.word(), stream.word()};
    end
    store.pages[addr] = page_copy;
    store_state[addr] = PS_FAILED;
  endfunction

  // A program cut by power loss leaves the page erased, written up to a beat
  // at or before the trailer parity, or written with weak cells that read
  // as ones. Weak cells put more than t errors into one codeword, so a torn
  // page never reads back as a good one.
  function automatic void leave_torn(int prog, bit [26:0] addr, int die);
    string left;
    int mode;
    mode = stream.range(2, 0);
    page_copy = die_data[die];
    if (mode == 0) begin
      left = "left erased";
    end else if (mode == 1) begin
      int cut;
      cut = stream.range(PAGE_BEATS - PARITY_BEATS, 0);
      for (int index = cut; index < PAGE_BEATS; index++) page_copy[index] = '1;
      left = $sformatf("written up to beat %0d", cut);
    end else begin
      int codeword;
      int bits;
      int weak_cells;
      int flips;
      codeword = stream.range(CHUNKS, 0);
      bits = (codeword == CHUNKS) ? TRAILER_BITS : CHUNK_BITS;
      weak_cells = 0;
      while (weak_cells <= 2 * BCH_T) begin
        int position;
        position = stream.range(bits - 1, 0);
        if (!page_copy[codeword*CODEWORD_BEATS+position/64][position%64]) begin
          page_copy[codeword*CODEWORD_BEATS+position/64][position%64] = 1'b1;
          weak_cells++;
        end
      end
      flips = stream.range(400, 0);
      for (int flip = 0; flip < flips; flip++) begin
        int position;
        position = stream.range(PAGE_BEATS * 64 - 1, 0);
        page_copy[position/64][position%64] = 1'b1;
      end
      left = $sformatf(
          "written with %0d weak cells in %s and up to %0d elsewhere",
          weak_cells,
          (codeword == CHUNKS) ? "the trailer" : $sformatf(
              "chunk %0d", codeword
          ),
          flips
      );
    end
    if (mode != 0) begin
      store.pages[addr] = page_copy;
      store_state[addr] = PS_TORN;
    end
    $display("[%0d] tear: %s, page %0d of type %0d, %s", cycle, addr_text(addr), progs[prog].seq,
             progs[prog].ptype, left);
  endfunction

  function automatic void store_page(int prog, int die, input bit torn);
    bit [26:0] addr;
    addr = progs[prog].addr;
    if (store.pages.exists(addr))
      tb_error($sformatf("program of %s, which is not erased", addr_text(addr)));
    if (torn) leave_torn(prog, addr, die);
    else begin
      store.pages[addr] = die_data[die];
      store_state[addr] = PS_PROGRAMMED;
    end
  endfunction

  // Start the program of the page in page_buffer
  function automatic void start_program(int prog);
    int die;
    die = progs[prog].addr[22:21];
    progs[prog].has_data = 1;
    progs[prog].data_cycle = cycle;
    progs[prog].magic = page_buffer[2112][31:0] == PAGE_MAGIC;
    progs[prog].generation = page_buffer[2112][63:32];
    progs[prog].seq = page_buffer[2113][11:0];
    progs[prog].ptype = page_buffer[2113][23:16];
    if (progs[prog].magic && progs[prog].ptype == PT_SEAL) begin
      seal_data[prog] = page_buffer;
      seal_progs.push_back(prog);
    end
    die_data[die] = page_buffer;
    die_prog[die] = prog;
    die_done_at[die] = cycle + flash_prog_time + stream.range(flash_prog_jitter, 0);
  endfunction

  // Seal gate: nothing but the seal itself may be outstanding when it starts
  function automatic void seal_gate(beat_t first_beat, bit own_command);
    int others;
    if (first_beat[31:0] != SEAL_MAGIC) return;
    others = programs_outstanding - (own_command ? 1 : 0);
    if (others != 0) begin
      seal_gate_violation = 1;
      tb_error($sformatf(
               "seal of generation %0d starts on channel %0d with %0d programs outstanding",
               first_beat[63:32],
               CHAN,
               others
               ));
    end
  endfunction

  // Reset or power cut: programs with all their data finish (or tear), the
  // rest of the queue is lost
  function automatic void drop_state(bit tear);
    if (tear && incoming.size() != 0)
      $display(
          "[%0d] tear: channel %0d loses a page after %0d of its beats",
          cycle,
          CHAN,
          incoming.size()
      );
    for (int die = 0; die < MAX_DIES; die++) begin
      if (die_done_at[die] != 0) store_page(die_prog[die], die, tear);
      die_busy[die] = 0;
      die_done_at[die] = 0;
      die_prog[die] = -1;
    end
    if (outstanding_here != 0) begin
      foreach (progs[index]) begin
        if (progs[index].chan == CHAN && !progs[index].done && !progs[index].dropped) begin
          progs[index].dropped = 1;
          programs_outstanding--;
        end
      end
      outstanding_here = 0;
    end
    waiting_data.delete();
    incoming.delete();
    early_pages.delete();
    early_first_cycles.delete();
    reads.delete();
    statuses.delete();
    reading = 0;
  endfunction

  initial begin
    for (int die = 0; die < MAX_DIES; die++) begin
      die_prog[die] = -1;
      die_done_at[die] = 0;
      die_busy[die] = 0;
    end
    o_cmd_ready = 0;
    o_sts_valid = 0;
    o_sts = '0;
    o_fw_tready = 0;
    o_fr_tvalid = 0;
    o_fr_tdata = '0;
    o_fr_tlast = 0;
  end

  always @(posedge i_clk) begin
    bit torn;

    // The tests raise the tear at the edge that drives reset, so this block
    // can see it while i_rst_n is still high. We treat the tear as a reset
    // of its own and take no input at that edge, because a beat taken after
    // the drop would start a new page.
    torn = tear_request && !tear_done[CHAN];
    if (torn) begin
      drop_state(1);
      tear_done[CHAN] = 1;
    end
    if (torn || !i_rst_n) begin
      drop_state(0);
      o_cmd_ready <= 0;
      o_sts_valid <= 0;
      o_fw_tready <= 0;
      o_fr_tvalid <= 0;
      o_fr_tlast  <= 0;
    end else begin
      // command queue
      if (i_cmd_valid && o_cmd_ready) begin
        int die;
        bit [26:0] addr;
        die  = i_cmd.die;
        addr = flash_addr(CHAN, i_cmd.die, i_cmd.block, i_cmd.page);
        if (!flash_chan_enable[CHAN] || die >= flash_dies)
          tb_error($sformatf("command to disabled channel %0d die %0d", CHAN, die));
        if (die_busy[die])
          tb_error($sformatf("command to busy die: channel %0d die %0d", CHAN, die));
        die_busy[die] = 1;
        case (i_cmd.op)
          FOP_PROGRAM: begin
            prog_rec_t record;
            if (i_cmd.read_offset != 0)
              tb_error($sformatf("program of %s carries read offset %h", addr_text(addr),
                                 i_cmd.read_offset));
            record = '{default: 0};
            record.chan = CHAN;
            record.addr = addr;
            record.tag = i_cmd.tag;
            record.cmd_cycle = cycle;
            record.seq = -1;
            progs.push_back(record);
            programs_outstanding++;
            outstanding_here++;
            if (block_last_page.exists(addr[26:9]) && block_last_page[addr[26:9]] >= i_cmd.page)
              tb_error($sformatf(
                       "program of %s after page %0d of that block",
                       addr_text(
                           addr
                       ),
                       block_last_page[addr[26:9]]
                       ));
            block_last_page[addr[26:9]] = i_cmd.page;
            if (flash_check_pool && !pool_allowed.exists(addr[26:9]))
              tb_error($sformatf("program of %s outside the pool", addr_text(addr)));
            if (early_pages.size() != 0) begin
              page_buffer = early_pages.pop_front();
              progs[progs.size()-1].first_beat_cycle = early_first_cycles.pop_front();
              progs[progs.size()-1].first_beat = page_buffer[0];
              seal_gate(page_buffer[0], 1);
              start_program(progs.size() - 1);
            end else begin
              waiting_data.push_back(progs.size() - 1);
            end
          end
          FOP_READ_PAGE, FOP_READ_TRAILER: begin
            int read_time;
            read_time = flash_chan_read_time.exists(CHAN) ? flash_chan_read_time[CHAN] :
                flash_read_time;
            reads.push_back('{addr, i_cmd.tag, i_cmd.op == FOP_READ_TRAILER, i_cmd.read_offset,
                            longint'(cycle) + read_time});
            reads_issued++;
            if (i_cmd.op == FOP_READ_PAGE) full_reads_issued++;
          end
          default:
          tb_error($sformatf("unknown flash operation %0d on channel %0d", i_cmd.op, CHAN));
        endcase
      end

      // program data
      if (i_fw_tvalid && o_fw_tready) begin
        if (incoming.size() == 0) begin
          seal_gate(i_fw_tdata, waiting_data.size() != 0);
          incoming_first_cycle = cycle;
          if (waiting_data.size() != 0) begin
            progs[waiting_data[0]].first_beat_cycle = cycle;
            progs[waiting_data[0]].first_beat = i_fw_tdata;
          end
        end
        incoming.push_back(i_fw_tdata);
        if (i_fw_tlast != (incoming.size() == PAGE_BEATS))
          tb_error(
              $sformatf(
              "channel %0d: tlast %0b on program beat %0d", CHAN, i_fw_tlast, incoming.size() - 1));
        if (i_fw_tlast || incoming.size() == PAGE_BEATS) begin
          page_buffer = new[incoming.size()];
          foreach (incoming[index]) page_buffer[index] = incoming[index];
          incoming.delete();
          if (page_buffer.size() == PAGE_BEATS) begin
            if (waiting_data.size() != 0) begin
              int prog;
              prog = waiting_data.pop_front();
              progs[prog].first_beat_cycle = incoming_first_cycle;
              progs[prog].first_beat = page_buffer[0];
              start_program(prog);
            end else begin
              early_pages.push_back(page_buffer);
              early_first_cycles.push_back(incoming_first_cycle);
            end
          end
        end
      end

      // dies finishing their programs
      for (int die = 0; die < MAX_DIES; die++) begin
        if (die_done_at[die] != 0 && cycle >= die_done_at[die]) begin
          fail_mode_e mode;
          int prog;
          bit fail;
          prog = die_prog[die];
          fail = program_fails(die, mode);
          if (fail) begin
            if (store.pages.exists(progs[prog].addr))
              tb_error($sformatf("program of %s, which is not erased", addr_text(progs[prog].addr)
                       ));
            leave_failed(progs[prog].addr, die, mode);
          end else begin
            store_page(prog, die, 0);
          end
          progs[prog].fail = fail;
          statuses.push_back('{progs[prog].tag, fail, die, prog, 0});
          die_done_at[die] = 0;
        end
      end

      // status queue
      if (o_sts_valid && i_sts_ready) begin
        status_t status;
        status = statuses.pop_front();
        die_busy[status.die] = 0;
        if (status.prog >= 0) begin
          progs[status.prog].done = 1;
          progs[status.prog].sts_cycle = cycle;
          programs_outstanding--;
          outstanding_here--;
        end
      end

      // read data, in command order
      if (o_fr_tvalid && i_fr_tready) read_pos++;
      if (reading && read_pos == read_beats.size()) begin
        bit fail;

        // draw only when asked, so that other tests keep their random sequence
        fail = 0;
        if (flash_read_fail_pct != 0) fail = stream.percent() < flash_read_fail_pct;
        statuses.push_back('{read_tag, fail, read_die, -1, cycle + flash_read_status_hold});
        reading = 0;
      end
      if (!reading && reads.size() != 0 && cycle >= reads[0].ready_at) begin
        read_op_t op;
        op = reads.pop_front();
        store.read_at(op.addr, op.offset, page_buffer);
        if (op.trailer_only) begin
          read_beats = new[TRAILER_BEATS];
          foreach (read_beats[index]) read_beats[index] = page_buffer[CHUNKS*CODEWORD_BEATS+index];
        end else begin
          read_beats = page_buffer;
        end
        read_pos = 0;
        read_tag = op.tag;
        read_die = op.addr[22:21];
        reading  = 1;
      end

      o_cmd_ready <= stream.percent() >= flash_cmd_idle_pct && !flash_cmd_hold[CHAN];
      o_fw_tready <= stream.percent() >= flash_fw_idle_pct;
      if (statuses.size() != 0 && cycle >= statuses[0].due &&
          (o_sts_valid && !i_sts_ready || stream.percent() >= flash_sts_idle_pct)) begin
        o_sts_valid <= 1;
        o_sts <= '{tag: statuses[0].tag, fail: statuses[0].fail};
      end else begin
        o_sts_valid <= 0;
      end
      if (reading && (o_fr_tvalid && !i_fr_tready || stream.percent() >= flash_fr_idle_pct)) begin
        o_fr_tvalid <= 1;
        o_fr_tdata  <= read_beats[read_pos];
        o_fr_tlast  <= read_pos == read_beats.size() - 1;
      end else begin
        o_fr_tvalid <= 0;
        o_fr_tlast  <= 0;
      end
    end
  end

endmodule
