// Host front-end model: admissions, completions, acknowledgments, abandons, flush events, quiesce
module psb_host_bfm
  import psb_pkg::*;
  import psb_model_pkg::*;
  import psb_tb_pkg::*;
#(
    parameter int ENTRIES = 2048
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_adm_valid,
    input  logic                       i_adm_ready,
    output logic      [     TAG_W-1:0] o_adm_tag,
    output logic                       o_cmp_valid,
    input  logic                       i_cmp_ready,
    output logic      [     TAG_W-1:0] o_cmp_tag,
    output logic      [   ENTRY_W-1:0] o_cmp_entry,
    output logic      [   CLASS_W-1:0] o_cmp_class,
    output logic      [HOST_TAG_W-1:0] o_cmp_host_tag,
    input  logic                       i_ack_valid,
    output logic                       o_ack_ready,
    input  logic      [     TAG_W-1:0] i_ack_tag,
    input  logic                       i_ack_granted,
    output logic                       o_abn_valid,
    input  logic                       i_abn_ready,
    output logic      [     TAG_W-1:0] o_abn_tag,
    output logic                       o_fl_valid,
    input  logic                       i_fl_ready,
    output flush_op_e                  o_fl_op,
    output logic      [   ENTRY_W-1:0] o_fl_entry,
    input  logic                       i_quiesce_req,
    output logic                       o_quiesce_ack
);

  typedef struct {
    bit [TAG_W-1:0]  tag;
    int unsigned     entry;
    int unsigned     class_id;
    bit [63:0]       host_tag;
    longint unsigned after_admits;
    longint unsigned not_before;
    longint unsigned accept_cycle;
    expect_e         expected;
  } completion_t;

  typedef struct {
    bit [TAG_W-1:0]  tag;
    longint unsigned not_before;
  } tag_item_t;

  typedef struct {
    flush_op_e       op;
    int unsigned     entry;
    longint unsigned not_before;
  } flush_item_t;

  // Host view of the block
  bit tag_in_flight[TAGS];
  host_entry_e entry_state[ENTRIES];
  bit entry_pending[ENTRIES];
  int unsigned entry_class[ENTRIES];
  bit [63:0] entry_host_tag[ENTRIES];
  bit [31:0] entry_stamp[ENTRIES];
  bit [31:0] stamp_next;
  bit open;

  tag_item_t admit_queue[$];
  completion_t complete_queue[$];
  tag_item_t abandon_queue[$];
  flush_item_t flush_queue[$];
  completion_t waiting_ack[$];
  tb_random stream = new("host");

  longint unsigned admitted;
  longint unsigned admits_queued;
  longint unsigned completed;
  longint unsigned acked;
  longint unsigned granted;
  longint unsigned refused;
  longint unsigned abandoned;
  longint unsigned flushed;
  int host_protocol_expected;
  int flush_protocol_expected;
  int quiesce_delay = 30;
  int quiesce_waited;
  longint unsigned last_admit_cycle;
  longint unsigned last_abandon_cycle;
  completion_t acks[$];
  bit keep_acks;

  initial begin
    o_adm_valid = 0;
    o_cmp_valid = 0;
    o_ack_ready = 0;
    o_abn_valid = 0;
    o_fl_valid = 0;
    o_quiesce_ack = 0;
    clear_view();
  end

  // A reset of the block loses everything the block held
  function automatic void clear_view();
    foreach (tag_in_flight[tag]) tag_in_flight[tag] = 0;
    foreach (entry_state[entry]) begin
      entry_state[entry]   = EN_FREE;
      entry_pending[entry] = 0;
    end
    stamp_next = 0;
    open = 0;
    waiting_ack.delete();
  endfunction

  // A request already presented stays until it is taken, because valid
  // may not drop before ready
  function automatic void drop_queues();
    if (admit_queue.size() != 0) admit_queue = o_adm_valid ? admit_queue[0:0] : '{};
    if (complete_queue.size() != 0) complete_queue = o_cmp_valid ? complete_queue[0:0] : '{};
    if (abandon_queue.size() != 0) abandon_queue = o_abn_valid ? abandon_queue[0:0] : '{};
    if (flush_queue.size() != 0) flush_queue = o_fl_valid ? flush_queue[0:0] : '{};
    admits_queued = admitted + admit_queue.size();
  endfunction

  task automatic admit(int tag, int delay = 0);
    admit_queue.push_back('{TAG_W'(tag), cycle + longint'(delay)});
    admits_queued++;
  endtask

  // Completion presented once every admission queued so far has been taken
  task automatic complete(int tag, int entry, int class_id, bit [63:0] host_tag, int delay = 0,
                          bit after_admits = 1);
    completion_t item;
    item.accept_cycle = 0;
    item.expected = EXPECT_REFUSE;
    item.tag = TAG_W'(tag);
    item.entry = entry;
    item.class_id = class_id;
    item.host_tag = host_tag;
    item.after_admits = after_admits ? admits_queued : 0;
    item.not_before = cycle + longint'(delay);
    complete_queue.push_back(item);
  endtask

  task automatic write(int tag, int entry, int class_id, bit [63:0] host_tag);
    admit(tag);
    complete(tag, entry, class_id, host_tag);
  endtask

  task automatic abandon(int tag, int delay = 0);
    abandon_queue.push_back('{TAG_W'(tag), cycle + longint'(delay)});
  endtask

  task automatic flush(flush_op_e op, int entry, int delay = 0);
    flush_queue.push_back('{op, entry, cycle + longint'(delay)});
  endtask

  function automatic bit idle();
    return admit_queue.size() == 0 && complete_queue.size() == 0 && abandon_queue.size() == 0 &&
        flush_queue.size() == 0 && waiting_ack.size() == 0 && !o_adm_valid && !o_cmp_valid &&
        !o_abn_valid && !o_fl_valid;
  endfunction

  task automatic wait_idle(int limit = 1000000);
    int waited;
    waited = 0;
    while (!idle()) begin
      @(posedge i_clk);
      if (++waited > limit) tb_fail("host traffic did not drain");
    end
  endtask

  task automatic wait_acks(int limit = 100000);
    int waited;
    waited = 0;
    while (waiting_ack.size() != 0 || complete_queue.size() != 0 || o_cmp_valid) begin
      @(posedge i_clk);
      if (++waited > limit) tb_fail("acknowledgments did not arrive");
    end
  endtask

  function automatic int tags_in_flight();
    int count;
    count = 0;
    foreach (tag_in_flight[tag]) count += tag_in_flight[tag];
    return count;
  endfunction

  function automatic bit entry_free(int entry);
    return entry_state[entry] == EN_FREE && !entry_pending[entry];
  endfunction

  // Entries listed now, in acknowledgment order
  function automatic void listed(ref model_entry_t entries[$]);
    entries.delete();
    foreach (entry_state[entry]) begin
      if (entry_state[entry] != EN_FREE)
        entries.push_back('{entry, entry_class[entry], entry_host_tag[entry], entry_stamp[entry]});
    end
    entries.sort() with (item.stamp);
  endfunction

  function automatic int listed_in_class(int class_id);
    int count;
    count = 0;
    foreach (entry_state[entry]) begin
      if (entry_state[entry] != EN_FREE && entry_class[entry] == class_id) count++;
    end
    return count;
  endfunction

  // Whether admission is open for a completion taken in this cycle
  function automatic expect_e open_now();
    if (!open) return EXPECT_REFUSE;
    if (!fault_seen || cycle <= fault_cycle) return EXPECT_GRANT;
    if (cycle < fault_cycle + 3) return EXPECT_EITHER;
    return EXPECT_REFUSE;
  endfunction

  function automatic bit ready_for(longint unsigned not_before);
    return cycle >= not_before && (host_valid_idle_pct == 0 || stream.percent() >= host_valid_idle_pct);
  endfunction

  // Queued requests are driven during reset as well, so that a test can
  // present them in the first cycle after reset ends. Nothing is taken then.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack_ready   <= 0;
      o_quiesce_ack <= 0;
      quiesce_waited = 0;
      clear_view();
      o_adm_valid <= admit_queue.size() != 0;
      if (admit_queue.size() != 0) o_adm_tag <= admit_queue[0].tag;
      o_cmp_valid <= complete_queue.size() != 0 && complete_queue[0].after_admits <= admitted;
      if (complete_queue.size() != 0) begin
        o_cmp_tag <= complete_queue[0].tag;
        o_cmp_entry <= ENTRY_W'(complete_queue[0].entry);
        o_cmp_class <= CLASS_W'(complete_queue[0].class_id);
        o_cmp_host_tag <= complete_queue[0].host_tag;
      end
      o_abn_valid <= abandon_queue.size() != 0;
      if (abandon_queue.size() != 0) o_abn_tag <= abandon_queue[0].tag;
      o_fl_valid <= flush_queue.size() != 0;
      if (flush_queue.size() != 0) begin
        o_fl_op <= flush_queue[0].op;
        o_fl_entry <= ENTRY_W'(flush_queue[0].entry);
      end
    end else begin
      // Tag errors of one cycle give one HOST_PROTOCOL pulse. An entry that
      // is not free is found later by wcq and counts on its own, so tests
      // keep it away from other errors. Only an inserted completion has its
      // entry looked up, and tests keep such errors out of the cycles just
      // after the fault, where either answer is allowed.
      bit tag_error;
      tag_error = 0;

      // completions see the tags as they were before this cycle's admissions
      if (o_cmp_valid && i_cmp_ready) begin
        completion_t item;
        bit in_flight;
        bit free;
        expect_e open_answer;
        item = complete_queue.pop_front();
        in_flight = tag_in_flight[item.tag];
        free = entry_free(item.entry);
        open_answer = open_now();
        item.accept_cycle = cycle;
        item.expected = (!in_flight || !free) ? EXPECT_REFUSE : open_answer;
        if (!in_flight) tag_error = 1;
        else if (!free && open_answer == EXPECT_GRANT) host_protocol_expected++;
        if (item.expected != EXPECT_REFUSE) entry_pending[item.entry] = 1;
        tag_in_flight[item.tag] = 0;
        waiting_ack.push_back(item);
        completed++;
      end
      if (o_adm_valid && i_adm_ready) begin
        tag_item_t item;
        item = admit_queue.pop_front();
        if (tag_in_flight[item.tag]) tag_error = 1;
        tag_in_flight[item.tag] = 1;
        admitted++;
        last_admit_cycle = cycle;
      end
      if (o_abn_valid && i_abn_ready) begin
        tag_item_t item;
        item = abandon_queue.pop_front();
        if (!tag_in_flight[item.tag]) tag_error = 1;
        tag_in_flight[item.tag] = 0;
        abandoned++;
        last_abandon_cycle = cycle;
      end
      if (tag_error) host_protocol_expected++;
      if (o_fl_valid && i_fl_ready) begin
        flush_item_t item;
        item = flush_queue.pop_front();
        case (item.op)
          FLUSH_START:
          if (entry_state[item.entry] == EN_LISTED) entry_state[item.entry] = EN_FLUSH;
          else flush_protocol_expected++;
          FLUSH_DONE:
          if (entry_state[item.entry] == EN_FLUSH) entry_state[item.entry] = EN_FREE;
          else flush_protocol_expected++;
          FLUSH_ABORT:
          if (entry_state[item.entry] == EN_FLUSH) entry_state[item.entry] = EN_LISTED;
          else flush_protocol_expected++;
          default: flush_protocol_expected++;
        endcase
        flushed++;
      end

      // acknowledgments, in completion order
      if (i_ack_valid && o_ack_ready) begin
        completion_t item;
        if (waiting_ack.size() == 0) begin
          tb_error($sformatf("acknowledgment of tag %0d without a completion", i_ack_tag));
        end else begin
          item = waiting_ack.pop_front();
          if (i_ack_tag != item.tag)
            tb_error($sformatf("acknowledgment of tag %0d, expected tag %0d", i_ack_tag, item.tag));
          if (item.expected == EXPECT_GRANT && !i_ack_granted)
            tb_error($sformatf(
                     "tag %0d entry %0d refused, expected granted (taken in cycle %0d)",
                     item.tag,
                     item.entry,
                     item.accept_cycle
                     ));
          if (item.expected == EXPECT_REFUSE && i_ack_granted)
            tb_error($sformatf(
                     "tag %0d entry %0d granted, expected refused (taken in cycle %0d)",
                     item.tag,
                     item.entry,
                     item.accept_cycle
                     ));
          entry_pending[item.entry] = 0;
          if (i_ack_granted) begin
            entry_state[item.entry] = EN_LISTED;
            entry_class[item.entry] = item.class_id;
            entry_host_tag[item.entry] = item.host_tag;
            entry_stamp[item.entry] = stamp_next;
            stamp_next++;
            granted++;
          end else begin
            refused++;
          end
          item.expected = i_ack_granted ? EXPECT_GRANT : EXPECT_REFUSE;
          if (keep_acks) acks.push_back(item);
          acked++;
        end
      end

      // drive the next items
      if (!(o_adm_valid && !i_adm_ready)) begin
        if (admit_queue.size() != 0 && ready_for(admit_queue[0].not_before)) begin
          o_adm_valid <= 1;
          o_adm_tag   <= admit_queue[0].tag;
        end else o_adm_valid <= 0;
      end
      if (!(o_cmp_valid && !i_cmp_ready)) begin
        if (complete_queue.size() != 0 && admitted >= complete_queue[0].after_admits && ready_for(
                complete_queue[0].not_before
            )) begin
          o_cmp_valid <= 1;
          o_cmp_tag <= complete_queue[0].tag;
          o_cmp_entry <= ENTRY_W'(complete_queue[0].entry);
          o_cmp_class <= CLASS_W'(complete_queue[0].class_id);
          o_cmp_host_tag <= complete_queue[0].host_tag;
        end else o_cmp_valid <= 0;
      end
      if (!(o_abn_valid && !i_abn_ready)) begin
        if (abandon_queue.size() != 0 && ready_for(abandon_queue[0].not_before)) begin
          o_abn_valid <= 1;
          o_abn_tag   <= abandon_queue[0].tag;
        end else o_abn_valid <= 0;
      end
      if (!(o_fl_valid && !i_fl_ready)) begin
        if (flush_queue.size() != 0 && ready_for(flush_queue[0].not_before)) begin
          o_fl_valid <= 1;
          o_fl_op <= flush_queue[0].op;
          o_fl_entry <= ENTRY_W'(flush_queue[0].entry);
        end else o_fl_valid <= 0;
      end
      o_ack_ready <= stream.percent() >= host_ack_idle_pct;

      // quiesce acknowledgment after a delay, dropped with the request
      if (!i_quiesce_req) begin
        quiesce_waited = 0;
        o_quiesce_ack <= 0;
      end else begin
        if (quiesce_delay >= 0 && quiesce_waited >= quiesce_delay) o_quiesce_ack <= 1;
        quiesce_waited++;
      end
    end
  end

endmodule
