// Configuration registers. Each register holds one field of cfg_t from bit
// 0 up, and a write is refused when it sets a bit above the field, falls
// outside the range the units can use, or arrives outside IDLE or during a
// command. We build the written configuration in one pass over the map and
// keep it only when the write is allowed.
module psb_regs_cfg
  import psb_pkg::*;
  import psb_resume_pkg::LIST_ENTRIES;
#(
    parameter int CHANNELS = 8,
    parameter int DIES     = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_write,
    input  logic [          11:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic                  i_open,
    output logic                  o_hit,
    output logic                  o_refused,
    output logic [APB_DATA_W-1:0] o_rdata,
    output cfg_t                  o_cfg,
    output logic                  o_cfg_ok
);

  // power monitor
  localparam logic [11:0] OFS_PG_ENABLE = 12'h200;
  localparam logic [11:0] OFS_FAULT_WINDOW = 12'h204;
  localparam logic [11:0] OFS_DEBOUNCE_WINDOW = 12'h208;
  localparam logic [11:0] OFS_IIR_SHIFT = 12'h20C;
  localparam logic [11:0] OFS_V_DROPOUT = 12'h210;
  localparam logic [11:0] OFS_CAP_COEFF = 12'h214;
  localparam logic [11:0] OFS_STALE_TIMEOUT = 12'h218;
  localparam logic [11:0] OFS_HEALTH_INTERVAL = 12'h21C;
  localparam logic [11:0] OFS_HEALTH_PULSE = 12'h220;
  localparam logic [11:0] OFS_HEALTH_SETTLE = 12'h224;
  localparam logic [11:0] OFS_HEALTH_CURRENT = 12'h228;
  localparam logic [11:0] OFS_CAP_MIN = 12'h22C;
  localparam logic [11:0] OFS_CAP_MAX = 12'h230;
  localparam logic [11:0] OFS_CAP_ALARM = 12'h234;

  // sequencer
  localparam logic [11:0] OFS_SHED_BUDGET = 12'h280;
  localparam logic [11:0] OFS_QUIESCE_BUDGET = 12'h284;
  localparam logic [11:0] OFS_DRAIN_BUDGET = 12'h288;
  localparam logic [11:0] OFS_JOURNAL_BUDGET = 12'h28C;
  localparam logic [11:0] OFS_SEAL_BUDGET = 12'h290;
  localparam logic [11:0] OFS_SHED_MASK = 12'h294;
  localparam logic [11:0] OFS_ENERGY_PER_ENTRY = 12'h298;
  localparam logic [11:0] OFS_ENERGY_RESERVE = 12'h29C;
  localparam logic [11:0] OFS_GENERATION = 12'h2A0;

  // flash geometry
  localparam logic [11:0] OFS_CHAN_ENABLE = 12'h300;
  localparam logic [11:0] OFS_DIES = 12'h304;
  localparam logic [11:0] OFS_PAGES_PER_BLOCK = 12'h308;

  // DRAM ranges
  localparam logic [11:0] OFS_CACHE_BASE_LO = 12'h380;
  localparam logic [11:0] OFS_CACHE_BASE_HI = 12'h384;
  localparam logic [11:0] OFS_JOURNAL_BASE_LO = 12'h388;
  localparam logic [11:0] OFS_JOURNAL_BASE_HI = 12'h38C;
  localparam logic [11:0] OFS_JOURNAL_SIZE = 12'h390;
  localparam logic [11:0] OFS_JOURNAL_START = 12'h394;
  localparam logic [11:0] OFS_JOURNAL_END = 12'h398;
  localparam logic [11:0] OFS_JOURNAL_FULL = 12'h39C;
  localparam logic [11:0] OFS_BITMAP_BASE_LO = 12'h3A0;
  localparam logic [11:0] OFS_BITMAP_BASE_HI = 12'h3A4;
  localparam logic [11:0] OFS_BITMAP_LEN = 12'h3A8;

  // resume
  localparam logic [11:0] OFS_GEN_MIN = 12'h400;
  localparam logic [11:0] OFS_GEN_MAX = 12'h404;
  localparam logic [11:0] OFS_SCAN_COUNT = 12'h408;
  localparam logic [11:0] OFS_RETRY_COUNT = 12'h40C;
  localparam logic [11:0] OFS_RETRY_OFFSET1 = 12'h420;

  // limits
  localparam int ADDR_HI_W = AXI_ADDR_W - 32;
  localparam int RANGE_ALIGN_W = $clog2(BURST_BYTES);
  localparam int PAGES_PER_BLOCK_MAX = 2 ** PAGE_W;

  // The filter difference has 13 signed bits, so a shift of 12 or more
  // rounds every rise to zero and the filter never follows the voltage up.
  localparam int IIR_SHIFT_MAX = 11;

  // RETRY_OFFSET1 to RETRY_OFFSET8 fill one aligned block of 32 bytes
  localparam int RETRY_BLOCK_LSB = 5;

  localparam logic [MAX_CHANNELS-1:0] CHAN_LEGAL = MAX_CHANNELS'((33'd1 << CHANNELS) - 1);

  localparam cfg_t CFG_RESET = '{
      pg_enable: '1,
      fault_window: 16'd32,
      debounce_window: 16'd32,
      iir_shift: 4'd2,
      v_dropout: 12'd1024,
      cap_coeff: 16'd256,
      stale_timeout: 16'd4096,
      health_interval: 32'd0,
      health_pulse: 16'd256,
      health_settle: 16'd64,
      health_current: 16'd256,
      cap_min: 16'd0,
      cap_max: 16'hFFFF,
      cap_alarm: 16'd0,
      shed_budget: 32'd65536,
      quiesce_budget: 32'd65536,
      drain_budget: 32'd4194304,
      journal_budget: 32'd1048576,
      seal_budget: 32'd1048576,
      shed_mask: '1,
      energy_per_entry: 32'd0,
      energy_reserve: 32'd0,
      generation: 32'd1,
      chan_enable: CHAN_LEGAL,
      dies: 3'(DIES),
      pages_per_block: 10'd64,
      cache_base: 40'h00_0000_0000,
      journal_base: 40'h01_0000_0000,
      journal_size: 32'h0010_0000,
      journal_start: 32'd0,
      journal_end: 32'd0,
      journal_full: 1'b0,
      bitmap_base: 40'h01_0010_0000,
      bitmap_len: 32'd0,
      gen_min: 32'd0,
      gen_max: 32'hFFFF_FFFF,
      scan_count: 9'd0,
      retry_count: '0,
      retry_offset: '0
  };

  function automatic logic [APB_DATA_W-1:0] low_mask(int width);
    return (width >= APB_DATA_W) ? '1 : APB_DATA_W'((64'd1 << width) - 1);
  endfunction

  // levels 1 to count of the table
  function automatic logic [RETRY_LEVELS:1] levels_in_use(logic [LEVEL_W-1:0] count);
    logic [RETRY_LEVELS:1] used;
    for (int k = 1; k <= RETRY_LEVELS; k++) begin
      used[k] = (32'(count) >= k);
    end
    return used;
  endfunction

  // Offset k is unusable when it is zero or repeats a lower level, so the
  // table can be used up to the level below its lowest unusable offset.
  function automatic logic [RETRY_LEVELS:1] offsets_unusable(
      logic [RETRY_LEVELS:1][OFFSET_W-1:0] offsets);
    logic [RETRY_LEVELS:1] unusable;
    for (int k = 1; k <= RETRY_LEVELS; k++) begin
      unusable[k] = (offsets[k] == '0);
      for (int j = 1; j < k; j++) begin
        if (offsets[j] == offsets[k]) unusable[k] = 1'b1;
      end
    end
    return unusable;
  endfunction

  // The write checks keep every single-field condition of a dump, which
  // leaves ARM the two enable masks that a write may clear.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic config_valid(cfg_t cfg);
    return (cfg.chan_enable != '0) && (cfg.pg_enable != '0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam logic CFG_OK_RESET = config_valid(CFG_RESET);

  cfg_t                  cfg_r;
  cfg_t                  cfg_nxt;
  cfg_t                  cfg_written;
  logic                  cfg_ok_r;
  logic                  hit;
  logic                  any_mode;
  logic                  range_bad;
  logic [APB_DATA_W-1:0] field_mask;
  logic [APB_DATA_W-1:0] rdata;
  logic                  refused;

  // retry table checks
  logic [RETRY_LEVELS:1] retry_unusable;
  logic [RETRY_LEVELS:1] retry_count_used;
  logic [RETRY_LEVELS:1] retry_write_used;
  logic [RETRY_LEVELS:1] retry_clash;
  logic                  retry_offset_hit;
  logic [   LEVEL_W-1:0] retry_level;

  assign retry_unusable = offsets_unusable(cfg_r.retry_offset);
  assign retry_count_used = levels_in_use(cfg_r.retry_count);
  assign retry_write_used = levels_in_use(i_wdata[LEVEL_W-1:0]);
  assign retry_offset_hit = (i_offset[11:RETRY_BLOCK_LSB] == OFS_RETRY_OFFSET1[11:RETRY_BLOCK_LSB]);
  assign retry_level = LEVEL_W'(i_offset[RETRY_BLOCK_LSB-1:2]) + 1'b1;

  // an offset written at level k against the other offsets in use
  always_comb begin
    for (int k = 1; k <= RETRY_LEVELS; k++) begin
      retry_clash[k] = retry_count_used[k] && (32'(retry_level) != k) &&
          (cfg_r.retry_offset[k] == i_wdata[OFFSET_W-1:0]);
    end
  end

  // decode, read and candidate write
  always_comb begin
    hit         = 1'b1;
    any_mode    = 1'b0;
    range_bad   = 1'b0;
    field_mask  = '1;
    rdata       = '0;
    cfg_written = cfg_r;

    unique case (i_offset)
      OFS_PG_ENABLE: begin
        field_mask            = low_mask($bits(cfg_r.pg_enable));
        rdata                 = APB_DATA_W'(cfg_r.pg_enable);
        cfg_written.pg_enable = i_wdata[$bits(cfg_r.pg_enable)-1:0];
      end
      OFS_FAULT_WINDOW: begin
        field_mask               = low_mask($bits(cfg_r.fault_window));
        range_bad                = (i_wdata == '0);
        rdata                    = APB_DATA_W'(cfg_r.fault_window);
        cfg_written.fault_window = i_wdata[$bits(cfg_r.fault_window)-1:0];
      end
      OFS_DEBOUNCE_WINDOW: begin
        field_mask                  = low_mask($bits(cfg_r.debounce_window));
        range_bad                   = (i_wdata == '0);
        rdata                       = APB_DATA_W'(cfg_r.debounce_window);
        cfg_written.debounce_window = i_wdata[$bits(cfg_r.debounce_window)-1:0];
      end
      OFS_IIR_SHIFT: begin
        field_mask            = low_mask($bits(cfg_r.iir_shift));
        range_bad             = (i_wdata > APB_DATA_W'(IIR_SHIFT_MAX));
        rdata                 = APB_DATA_W'(cfg_r.iir_shift);
        cfg_written.iir_shift = i_wdata[$bits(cfg_r.iir_shift)-1:0];
      end
      OFS_V_DROPOUT: begin
        field_mask            = low_mask($bits(cfg_r.v_dropout));
        rdata                 = APB_DATA_W'(cfg_r.v_dropout);
        cfg_written.v_dropout = i_wdata[$bits(cfg_r.v_dropout)-1:0];
      end
      OFS_CAP_COEFF: begin
        field_mask            = low_mask($bits(cfg_r.cap_coeff));
        rdata                 = APB_DATA_W'(cfg_r.cap_coeff);
        cfg_written.cap_coeff = i_wdata[$bits(cfg_r.cap_coeff)-1:0];
      end
      OFS_STALE_TIMEOUT: begin
        field_mask                = low_mask($bits(cfg_r.stale_timeout));
        rdata                     = APB_DATA_W'(cfg_r.stale_timeout);
        cfg_written.stale_timeout = i_wdata[$bits(cfg_r.stale_timeout)-1:0];
      end
      OFS_HEALTH_INTERVAL: begin
        rdata                       = cfg_r.health_interval;
        cfg_written.health_interval = i_wdata;
      end
      OFS_HEALTH_PULSE: begin
        field_mask               = low_mask($bits(cfg_r.health_pulse));
        rdata                    = APB_DATA_W'(cfg_r.health_pulse);
        cfg_written.health_pulse = i_wdata[$bits(cfg_r.health_pulse)-1:0];
      end
      OFS_HEALTH_SETTLE: begin
        field_mask                = low_mask($bits(cfg_r.health_settle));
        rdata                     = APB_DATA_W'(cfg_r.health_settle);
        cfg_written.health_settle = i_wdata[$bits(cfg_r.health_settle)-1:0];
      end
      OFS_HEALTH_CURRENT: begin
        field_mask                 = low_mask($bits(cfg_r.health_current));
        rdata                      = APB_DATA_W'(cfg_r.health_current);
        cfg_written.health_current = i_wdata[$bits(cfg_r.health_current)-1:0];
      end
      OFS_CAP_MIN: begin
        field_mask          = low_mask($bits(cfg_r.cap_min));
        rdata               = APB_DATA_W'(cfg_r.cap_min);
        cfg_written.cap_min = i_wdata[$bits(cfg_r.cap_min)-1:0];
      end
      OFS_CAP_MAX: begin
        field_mask          = low_mask($bits(cfg_r.cap_max));
        rdata               = APB_DATA_W'(cfg_r.cap_max);
        cfg_written.cap_max = i_wdata[$bits(cfg_r.cap_max)-1:0];
      end
      OFS_CAP_ALARM: begin
        field_mask            = low_mask($bits(cfg_r.cap_alarm));
        rdata                 = APB_DATA_W'(cfg_r.cap_alarm);
        cfg_written.cap_alarm = i_wdata[$bits(cfg_r.cap_alarm)-1:0];
      end

      OFS_SHED_BUDGET: begin
        range_bad               = (i_wdata == '0);
        rdata                   = cfg_r.shed_budget;
        cfg_written.shed_budget = i_wdata;
      end
      OFS_QUIESCE_BUDGET: begin
        range_bad                  = (i_wdata == '0);
        rdata                      = cfg_r.quiesce_budget;
        cfg_written.quiesce_budget = i_wdata;
      end
      OFS_DRAIN_BUDGET: begin
        range_bad                = (i_wdata == '0);
        rdata                    = cfg_r.drain_budget;
        cfg_written.drain_budget = i_wdata;
      end
      OFS_JOURNAL_BUDGET: begin
        range_bad                  = (i_wdata == '0);
        rdata                      = cfg_r.journal_budget;
        cfg_written.journal_budget = i_wdata;
      end
      OFS_SEAL_BUDGET: begin
        range_bad               = (i_wdata == '0);
        rdata                   = cfg_r.seal_budget;
        cfg_written.seal_budget = i_wdata;
      end
      OFS_SHED_MASK: begin
        field_mask            = low_mask($bits(cfg_r.shed_mask));
        rdata                 = APB_DATA_W'(cfg_r.shed_mask);
        cfg_written.shed_mask = i_wdata[$bits(cfg_r.shed_mask)-1:0];
      end
      OFS_ENERGY_PER_ENTRY: begin
        rdata                        = cfg_r.energy_per_entry;
        cfg_written.energy_per_entry = i_wdata;
      end
      OFS_ENERGY_RESERVE: begin
        rdata                      = cfg_r.energy_reserve;
        cfg_written.energy_reserve = i_wdata;
      end
      OFS_GENERATION: begin
        range_bad              = (i_wdata == '0);
        rdata                  = cfg_r.generation;
        cfg_written.generation = i_wdata;
      end

      OFS_CHAN_ENABLE: begin
        field_mask              = low_mask($bits(cfg_r.chan_enable));
        range_bad               = (i_wdata[MAX_CHANNELS-1:0] & ~CHAN_LEGAL) != '0;
        rdata                   = APB_DATA_W'(cfg_r.chan_enable);
        cfg_written.chan_enable = i_wdata[MAX_CHANNELS-1:0];
      end
      OFS_DIES: begin
        field_mask       = low_mask($bits(cfg_r.dies));
        range_bad        = (i_wdata == '0) || (i_wdata > APB_DATA_W'(DIES));
        rdata            = APB_DATA_W'(cfg_r.dies);
        cfg_written.dies = i_wdata[$bits(cfg_r.dies)-1:0];
      end
      OFS_PAGES_PER_BLOCK: begin
        field_mask = low_mask($bits(cfg_r.pages_per_block));
        range_bad = (i_wdata == '0) || (i_wdata > APB_DATA_W'(PAGES_PER_BLOCK_MAX));
        rdata = APB_DATA_W'(cfg_r.pages_per_block);
        cfg_written.pages_per_block = i_wdata[$bits(cfg_r.pages_per_block)-1:0];
      end

      OFS_CACHE_BASE_LO: begin
        range_bad                    = (i_wdata[RANGE_ALIGN_W-1:0] != '0);
        rdata                        = cfg_r.cache_base[31:0];
        cfg_written.cache_base[31:0] = i_wdata;
      end
      OFS_CACHE_BASE_HI: begin
        field_mask                              = low_mask(ADDR_HI_W);
        rdata                                   = APB_DATA_W'(cfg_r.cache_base[AXI_ADDR_W-1:32]);
        cfg_written.cache_base[AXI_ADDR_W-1:32] = i_wdata[ADDR_HI_W-1:0];
      end
      OFS_JOURNAL_BASE_LO: begin
        range_bad                      = (i_wdata[RANGE_ALIGN_W-1:0] != '0);
        rdata                          = cfg_r.journal_base[31:0];
        cfg_written.journal_base[31:0] = i_wdata;
      end
      OFS_JOURNAL_BASE_HI: begin
        field_mask = low_mask(ADDR_HI_W);
        rdata = APB_DATA_W'(cfg_r.journal_base[AXI_ADDR_W-1:32]);
        cfg_written.journal_base[AXI_ADDR_W-1:32] = i_wdata[ADDR_HI_W-1:0];
      end
      OFS_JOURNAL_SIZE: begin
        range_bad = (i_wdata[RANGE_ALIGN_W-1:0] != '0) || (i_wdata <= cfg_r.journal_start) ||
            (i_wdata <= cfg_r.journal_end);
        rdata = cfg_r.journal_size;
        cfg_written.journal_size = i_wdata;
      end
      OFS_JOURNAL_START: begin
        any_mode                  = 1'b1;
        range_bad                 = (i_wdata >= cfg_r.journal_size);
        rdata                     = cfg_r.journal_start;
        cfg_written.journal_start = i_wdata;
      end
      OFS_JOURNAL_END: begin
        any_mode                = 1'b1;
        range_bad               = (i_wdata >= cfg_r.journal_size);
        rdata                   = cfg_r.journal_end;
        cfg_written.journal_end = i_wdata;
      end
      OFS_JOURNAL_FULL: begin
        any_mode                 = 1'b1;
        field_mask               = low_mask($bits(cfg_r.journal_full));
        rdata                    = APB_DATA_W'(cfg_r.journal_full);
        cfg_written.journal_full = i_wdata[0];
      end
      OFS_BITMAP_BASE_LO: begin
        range_bad                     = (i_wdata[RANGE_ALIGN_W-1:0] != '0);
        rdata                         = cfg_r.bitmap_base[31:0];
        cfg_written.bitmap_base[31:0] = i_wdata;
      end
      OFS_BITMAP_BASE_HI: begin
        field_mask                               = low_mask(ADDR_HI_W);
        rdata                                    = APB_DATA_W'(cfg_r.bitmap_base[AXI_ADDR_W-1:32]);
        cfg_written.bitmap_base[AXI_ADDR_W-1:32] = i_wdata[ADDR_HI_W-1:0];
      end
      OFS_BITMAP_LEN: begin
        range_bad = (i_wdata[RANGE_ALIGN_W-1:0] != '0) || (i_wdata > APB_DATA_W'(BITMAP_MAX_BYTES));
        rdata = cfg_r.bitmap_len;
        cfg_written.bitmap_len = i_wdata;
      end

      OFS_GEN_MIN: begin
        rdata               = cfg_r.gen_min;
        cfg_written.gen_min = i_wdata;
      end
      OFS_GEN_MAX: begin
        rdata               = cfg_r.gen_max;
        cfg_written.gen_max = i_wdata;
      end
      OFS_SCAN_COUNT: begin
        field_mask             = low_mask($bits(cfg_r.scan_count));
        range_bad              = (i_wdata > APB_DATA_W'(LIST_ENTRIES));
        rdata                  = APB_DATA_W'(cfg_r.scan_count);
        cfg_written.scan_count = i_wdata[$bits(cfg_r.scan_count)-1:0];
      end
      OFS_RETRY_COUNT: begin
        field_mask = low_mask($bits(cfg_r.retry_count));
        range_bad = (i_wdata > APB_DATA_W'(RETRY_LEVELS)) ||
            ((retry_unusable & retry_write_used) != '0);
        rdata = APB_DATA_W'(cfg_r.retry_count);
        cfg_written.retry_count = i_wdata[$bits(cfg_r.retry_count)-1:0];
      end

      default: begin
        if (retry_offset_hit) begin
          field_mask = low_mask(OFFSET_W);
          range_bad = retry_count_used[retry_level] &&
              ((i_wdata[OFFSET_W-1:0] == '0) || (retry_clash != '0));
          rdata = APB_DATA_W'(cfg_r.retry_offset[retry_level]);
          cfg_written.retry_offset[retry_level] = i_wdata[OFFSET_W-1:0];
        end else begin
          hit = 1'b0;
        end
      end
    endcase
  end

  assign refused = ((i_wdata & ~field_mask) != '0) || range_bad || !(any_mode || i_open);
  assign cfg_nxt = (i_write && hit && !refused) ? cfg_written : cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r    <= CFG_RESET;
      cfg_ok_r <= CFG_OK_RESET;
    end else begin
      cfg_r    <= cfg_nxt;
      cfg_ok_r <= config_valid(cfg_r);
    end
  end

  assign o_hit     = hit;
  assign o_refused = hit && refused;
  assign o_rdata   = rdata;
  assign o_cfg     = cfg_r;
  assign o_cfg_ok  = cfg_ok_r;

`ifndef SYNTHESIS
  // write checks hold on the stored configuration
  property p_windows_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) (cfg_r.fault_window != '0) &&
        (cfg_r.debounce_window != '0);
  endproperty
  a_windows_nonzero :
  assert property (p_windows_nonzero)
  else $error("psb_regs_cfg zero window stored");

  property p_geometry_legal;
    @(posedge i_clk) disable iff (!i_rst_n) ((cfg_r.chan_enable & ~CHAN_LEGAL) == '0) &&
        (cfg_r.dies != '0) && (32'(cfg_r.dies) <= DIES) && (cfg_r.pages_per_block != '0) &&
        (32'(cfg_r.pages_per_block) <= PAGES_PER_BLOCK_MAX);
  endproperty
  a_geometry_legal :
  assert property (p_geometry_legal)
  else $error("psb_regs_cfg illegal geometry stored");

  property p_ranges_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) (cfg_r.journal_size[RANGE_ALIGN_W-1:0] == '0) &&
        (cfg_r.bitmap_len[RANGE_ALIGN_W-1:0] == '0) && (cfg_r.bitmap_len <= BITMAP_MAX_BYTES) &&
        (cfg_r.cache_base[RANGE_ALIGN_W-1:0] == '0) &&
        (cfg_r.journal_base[RANGE_ALIGN_W-1:0] == '0) &&
        (cfg_r.bitmap_base[RANGE_ALIGN_W-1:0] == '0);
  endproperty
  a_ranges_aligned :
  assert property (p_ranges_aligned)
  else $error("psb_regs_cfg unaligned range stored");

  // the snapshot steps through the ring from the start pointer
  property p_pointers_in_ring;
    @(posedge i_clk) disable iff (!i_rst_n) (cfg_r.journal_start < cfg_r.journal_size) &&
        (cfg_r.journal_end < cfg_r.journal_size);
  endproperty
  a_pointers_in_ring :
  assert property (p_pointers_in_ring)
  else $error("psb_regs_cfg journal pointer outside the ring");

  property p_values_usable;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(cfg_r.iir_shift) <= IIR_SHIFT_MAX) &&
        (32'(cfg_r.scan_count) <= LIST_ENTRIES) && (cfg_r.generation != '0) &&
        (cfg_r.shed_budget != '0) && (cfg_r.quiesce_budget != '0) && (cfg_r.drain_budget != '0) &&
        (cfg_r.journal_budget != '0) && (cfg_r.seal_budget != '0);
  endproperty
  a_values_usable :
  assert property (p_values_usable)
  else $error("psb_regs_cfg unusable value stored");

  // every offset in use is nonzero and differs from the others
  property p_retry_table_usable;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(cfg_r.retry_count) <= RETRY_LEVELS) &&
        ((retry_unusable & retry_count_used) == '0);
  endproperty
  a_retry_table_usable :
  assert property (p_retry_table_usable)
  else $error("psb_regs_cfg unusable retry table stored");

  // configuration moves only in IDLE, apart from the journal pointers
  property p_frozen_when_closed;
    @(posedge i_clk) disable iff (!i_rst_n) !i_open |=> (cfg_r.pg_enable == $past(
        cfg_r.pg_enable
    )) && (cfg_r.chan_enable == $past(
        cfg_r.chan_enable
    )) && (cfg_r.journal_size == $past(
        cfg_r.journal_size
    )) && (cfg_r.generation == $past(
        cfg_r.generation
    )) && (cfg_r.retry_count == $past(
        cfg_r.retry_count
    )) && (cfg_r.retry_offset == $past(
        cfg_r.retry_offset
    ));
  endproperty
  a_frozen_when_closed :
  assert property (p_frozen_when_closed)
  else $error("psb_regs_cfg configuration changed outside IDLE");

  property p_cfg_ok_follows;
    @(posedge i_clk) disable iff (!i_rst_n) ##1 o_cfg_ok == config_valid(
        $past(cfg_r)
    );
  endproperty
  a_cfg_ok_follows :
  assert property (p_cfg_ok_follows)
  else $error("psb_regs_cfg cfg_ok out of step");
`endif

endmodule
