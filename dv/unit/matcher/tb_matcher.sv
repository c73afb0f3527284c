// Unit testbench of the trigger matcher against a behavioural model of the FIFO and the search.
// Integer indices and whole status words are used in part.
/* verilator lint_off UNUSEDSIGNAL */
module tb_matcher;
  import fv_pkg::*;
  import tb_matcher_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int Q = QUADRANTS;
  localparam int EXPIRED_BIT = TRIGGER_CODE_W + 15;  // sticky bit in a stored trigger word
  localparam int LOG_LIMIT = 20;  // failure messages printed per test
  localparam int POINTER_W = fv_matcher_pkg::TRIGGER_PTR_W;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                                              rst_n;
  logic            [TMR_COPIES-1:0]                  rst_tmr_n;
  logic            [TMR_COPIES-1:0]                  release_tmr_n;
  timebase_t                                         timebase;
  config_t                                           config_bundle;
  logic                                              accepted;
  logic            [     TAG_W-1:0]                  accepted_tag;
  logic                                              trigger_valid;
  trigger_t                                          trigger;
  logic                                              ec0;
  logic            [         Q-1:0]                  lookup_request;
  logic            [         Q-1:0][      TAG_W-1:0] lookup_tag;
  logic            [         Q-1:0]                  lookup_done;
  index_response_t [         Q-1:0]                  lookup_response;
  logic            [         Q-1:0][ RING_PTR_W-1:0] write_pointer;
  logic            [         Q-1:0][ RING_PTR_W-1:0] retire_pointer;
  logic            [         Q-1:0][      TAG_W-1:0] retire_crossing;
  logic            [         Q-1:0]                  read_valid;
  logic            [         Q-1:0][RING_ADDR_W-1:0] read_address;
  logic            [         Q-1:0]                  read_ready;
  logic            [         Q-1:0]                  read_data_valid;
  hit_codeword_t   [         Q-1:0]                  read_data;
  loss_range_t     [         Q-1:0][LOSS_RANGES-1:0] drop_ranges;
  logic            [         Q-1:0]                  late_valid;
  logic            [         Q-1:0][      TAG_W-1:0] late_tag;
  logic            [         Q-1:0]                  ring_low;
  logic            [         Q-1:0]                  hold_valid;
  logic            [         Q-1:0][      TAG_W-1:0] hold_tag;
  logic                                              guard_valid;
  logic            [     TAG_W-1:0]                  guard_tag;
  logic            [         Q-1:0]                  event_valid;
  event_word_t     [         Q-1:0]                  event_word;
  logic            [         Q-1:0]                  event_pop;
  trigger_head_t                                     head;
  logic                                              head_pop;
  logic                                              busy;
  count_steps_t                                      count_steps;

  fv_trigger_matcher u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (config_bundle),
      .i_accepted       (accepted),
      .i_accepted_tag   (accepted_tag),
      .i_trigger_valid  (trigger_valid),
      .i_trigger        (trigger),
      .i_ec0            (ec0),
      .o_lookup_request (lookup_request),
      .o_lookup_tag     (lookup_tag),
      .i_lookup_done    (lookup_done),
      .i_lookup_response(lookup_response),
      .i_write_pointer  (write_pointer),
      .i_retire_pointer (retire_pointer),
      .i_retire_crossing(retire_crossing),
      .o_read_valid     (read_valid),
      .o_read_address   (read_address),
      .i_read_ready     (read_ready),
      .i_read_data_valid(read_data_valid),
      .i_read_data      (read_data),
      .i_drop_ranges    (drop_ranges),
      .i_late_valid     (late_valid),
      .i_late_tag       (late_tag),
      .i_ring_low       (ring_low),
      .o_hold_valid     (hold_valid),
      .o_hold_tag       (hold_tag),
      .o_guard_valid    (guard_valid),
      .o_guard_tag      (guard_tag),
      .o_event_valid    (event_valid),
      .o_event_word     (event_word),
      .i_event_pop      (event_pop),
      .o_head           (head),
      .i_head_pop       (head_pop),
      .o_busy           (busy),
      .o_count_steps    (count_steps)
  );

  // KNOBS
  int hit_chance[Q];  // per mille, four chances per crossing
  int delay_max;  // extra crossings before a hit is written, at most the late bound
  int late_chance;  // per mille of generated hits that turn late
  int upset_chance;  // per mille of written hits with one or two flipped bits
  int pop_chance[Q];  // percent per cycle
  bit sink_stall[Q];
  int head_chance;  // percent per cycle
  bit head_stall;
  int ready_chance;  // percent per cycle
  bit ready_stall[Q];
  int grant_chance;  // percent of phase-1 slots given to lookups
  int lookup_delay_max;
  bit ring_low_random;
  bit lookup_error_next[Q];
  bit retire_override[Q];
  int retire_override_to[Q];
  bit drop_model;  // drop ranges come from the ring model, not the test
  int accept_lead;  // cycles from the acceptance pulse to the FIFO write, 4 in the chip
  bit hold_reset;
  bit [TMR_COPIES-1:0] copy_reset;

  // TEST BOOKKEEPING
  int passed;
  int failed;
  int errors;
  string test_name;
  int counted[COUNTERS];
  int expect_count[COUNTERS];
  bit count_checked[COUNTERS];
  int reads_accepted[Q];
  int sink_peak[Q];
  int hits_checked;
  int records_seen;
  int test_count;
  int shared_hits;

  task automatic fail(input string message);
    errors++;
    if (errors <= LOG_LIMIT) begin
      $display("[%0t] %s: %s", $time, test_name, message);
    end
  endtask

  // MODEL STATE
  int cycle;
  int l1id_next;
  int bcid_seed;
  hit_codeword_t ring_memory[Q][RING_DEPTH];
  int written[Q];  // writes since reset
  int retired[Q];
  int retire_tag_abs[Q];
  bit retire_started[Q];
  int latency_sample;  // LATENCY as sampled in the last strobe cycle
  int retire_latency;  // the sample of the cycle before, which the retention takes
  int index_pointer[Q][TAGS];
  int index_crossing[Q][TAGS];
  stored_hit ring_log[Q][$];
  int log_first[Q][$];  // first log entry of each write crossing
  stored_hit pending[Q][$];
  int late_due[Q][$];
  int late_report[Q][$];
  int late_log[Q][$];  // absolute tags reported late
  int late_log_cycle[Q][$];
  int drop_log[Q][$];  // absolute tags of hits dropped on a full ring
  bit drop_live[Q][LOSS_RANGES];
  int drop_first[Q][LOSS_RANGES];
  int drop_last[Q][LOSS_RANGES];
  int drop_newest[Q];

  bit lookup_busy[Q];
  int lookup_done_at[Q];
  index_response_t lookup_answer[Q];
  bit read_stage_valid[Q];
  hit_codeword_t read_stage_data[Q];

  event_word_t sink[Q][$];
  hit_t received[Q][$];

  trigger_record triggers[$];
  entry_record entries[$];
  bit searched[Q][int];  // L1ID and T of the triggers each engine has searched
  trigger_record quadrant_queue[Q][$];
  int occupancy;
  int slot_next;
  bit record_valid;
  entry_record record;
  bit record_ec0_seen;
  bit busy_expected;
  bit busy_known;
  int head_cooldown;

  // requests from the test sequence
  bit send_request;
  int send_age;
  int send_type;
  bit send_at_tag;  // the trigger takes send_tag as T instead of an age
  int send_tag;
  bit send_ec0;
  int last_trigger_crossing;
  trigger_record sent_trigger;
  bit sent_ec0;
  trigger_record accept_queue[$];  // accepted, not yet written to the FIFO
  int accept_due[$];

  function automatic int crossing_of(input int at_cycle);
    return at_cycle >>> 1;
  endfunction

  function automatic int now_crossing();
    return crossing_of(cycle);
  endfunction

  function automatic int age_of(input logic [TAG_W-1:0] tag);
    return modulo(now_crossing() - int'(tag), TAGS);
  endfunction

  // MODEL RESET
  task automatic reset_model();
    for (int q = 0; q < Q; q++) begin
      written[q] = 0;
      retired[q] = 0;
      retire_tag_abs[q] = 0;
      retire_started[q] = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        index_pointer[q][t]  = 0;
        index_crossing[q][t] = -1;
      end
      ring_log[q].delete();
      log_first[q].delete();
      pending[q].delete();
      late_due[q].delete();
      late_report[q].delete();
      late_log[q].delete();
      late_log_cycle[q].delete();
      drop_log[q].delete();
      drop_newest[q] = 0;
      for (int r = 0; r < LOSS_RANGES; r++) begin
        drop_live[q][r] = 1'b0;
      end
      lookup_busy[q] = 1'b0;
      read_stage_valid[q] = 1'b0;
      sink[q].delete();
      received[q].delete();
      quadrant_queue[q].delete();
      lookup_error_next[q] = 1'b0;
      retire_override[q]   = 1'b0;
      searched[q].delete();
    end
    triggers.delete();
    entries.delete();
    occupancy = 0;
    slot_next = 0;
    record_valid = 1'b0;
    record = null;
    busy_known = 1'b0;
    head_cooldown = 0;
    l1id_next = 0;
    last_trigger_crossing = -100;
    sent_trigger = null;
    sent_ec0 = 1'b0;
    accept_queue.delete();
    accept_due.delete();
    latency_sample = int'(config_bundle.latency);
    retire_latency = latency_sample;
  endtask

  // EXPECTED SEARCH RESULT
  // Hits written in the window's write crossings, kept when their tag is in the window.
  task automatic expected_hits(input int q, input trigger_record t, output stored_hit list[$],
                               output bit hit_error, output int corrected);
    int first_crossing;
    int final_crossing;
    int first_entry;
    int end_entry;
    first_crossing = t.tag - t.window_before + D;
    final_crossing = t.tag + t.window_after + D + t.late_bound;
    list.delete();
    hit_error = 1'b0;
    corrected = 0;
    if (final_crossing < 0) begin
      return;
    end
    if (final_crossing + 1 >= log_first[q].size()) begin
      fail($sformatf("q%0d trigger %0d checked before its window closed", q, t.index));
      return;
    end
    first_entry = (first_crossing < 0) ? 0 : log_first[q][first_crossing];
    end_entry   = log_first[q][final_crossing+1];
    for (int i = first_entry; i < end_entry; i++) begin
      stored_hit h;
      h = ring_log[q][i];
      if ((t.mode[q] == HITS_FROM_RETIRE) && (h.address < t.retire_from[q])) begin
        continue;
      end
      if (h.upset == 2) begin
        hit_error = 1'b1;
        continue;
      end
      if (h.upset == 1) begin
        corrected++;
      end
      if ((h.tag >= t.tag - t.window_before) && (h.tag <= t.tag + t.window_after)) begin
        list.push_back(h);
      end
    end
  endtask

  function automatic bit late_in_window(input int q, input trigger_record t);
    return tag_in_window(late_log[q], t);
  endfunction

  // A late tag reported within four cycles of turning late is entered before the tables are
  // read, even where the marker comes ahead of the report.
  function automatic bit late_due_in_window(input int q, input trigger_record t);
    for (int i = 0; i < late_report[q].size(); i++) begin
      int tag;
      tag = late_report[q][i];
      if ((tag >= t.tag - t.window_before) && (tag <= t.tag + t.window_after)
          && (late_due[q][i] <= 2 * (tag + D + t.late_bound + 1) + 4)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit tag_in_window(input int tags[$], input trigger_record t);
    foreach (tags[i]) begin
      if ((tags[i] >= t.tag - t.window_before) && (tags[i] <= t.tag + t.window_after)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A loss table may over-cover a window near other losses.
  function automatic bit tag_near(input int tags[$], input trigger_record t);
    foreach (tags[i]) begin
      if ((tags[i] > t.tag - 300) && (tags[i] < t.tag + 40)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // With more than two late tags around a window the table may have widened over it.
  function automatic bit late_crowded(input int q, input trigger_record t);
    int near;
    near = 0;
    for (int i = 0; i < late_log[q].size(); i++) begin
      if ((late_log[q][i] > t.tag - 300) && (late_log[q][i] < t.tag + 40)) begin
        near++;
      end
    end
    return near > 2;
  endfunction

  // QUADRANT RESULT CHECK
  task automatic check_quadrant(input int q, input end_marker_t marker);
    trigger_record t;
    stored_hit expected[$];
    bit hit_error;
    int corrected;
    quadrant_status_t status;
    logic [5:0] want;
    logic [5:0] mask;

    if (quadrant_queue[q].size() == 0) begin
      fail($sformatf("q%0d end marker for slot %0d with no trigger pending", q, marker.slot));
      received[q].delete();
      return;
    end
    t = quadrant_queue[q].pop_front();
    t.marker_seen[q] = 1'b1;
    status = marker.status;

    if (int'(marker.slot) != t.slot % TRIGGER_DEPTH) begin
      fail($sformatf(
           "q%0d trigger %0d marker slot %0d, expected %0d",
           q,
           t.index,
           marker.slot,
           t.slot % TRIGGER_DEPTH
           ));
    end
    if (int'(marker.hits) != received[q].size()) begin
      fail($sformatf(
           "q%0d trigger %0d marker counts %0d hits, %0d arrived",
           q,
           t.index,
           marker.hits,
           received[q].size()
           ));
    end

    if ((t.mode[q] != HITS_NONE) && (t.mode[q] != HITS_ANY)) begin
      expected_hits(q, t, expected, hit_error, corrected);
    end
    if ((t.mode[q] == HITS_EXACT) || (t.mode[q] == HITS_FROM_RETIRE)) begin
      expect_count[COUNT_HIT_CORRECTED] += corrected;
      expect_count[COUNT_HIT_UNCORRECTABLE] += count_uncorrectable(q, t);
    end
    if (t.mode[q] == HITS_NONE) begin
      expected.delete();
    end

    if (t.mode[q] == HITS_ANY) begin
      expected = received_as_stored(q);
    end
    if ((t.mode[q] != HITS_PREFIX) && (received[q].size() != expected.size())) begin
      fail($sformatf(
           "q%0d trigger %0d (T %0d) got %0d hits, expected %0d",
           q,
           t.index,
           t.tag,
           received[q].size(),
           expected.size()
           ));
    end
    if ((t.mode[q] == HITS_PREFIX) && (received[q].size() > expected.size())) begin
      fail($sformatf(
           "q%0d trigger %0d got %0d hits, more than the %0d in its window",
           q,
           t.index,
           received[q].size(),
           expected.size()
           ));
    end
    for (int i = 0; (i < received[q].size()) && (i < expected.size()); i++) begin
      if (received[q][i] != expected[i].hit) begin
        fail($sformatf(
             "q%0d trigger %0d hit %0d is %h, expected %h (address %0d)",
             q,
             t.index,
             i,
             received[q][i],
             expected[i].hit,
             expected[i].address
             ));
        break;
      end
      expected[i].delivered++;
      if (expected[i].delivered == 2) begin
        shared_hits++;
      end
    end
    hits_checked += received[q].size();

    // status bits
    want = t.status[q];
    mask = t.status_mask[q];
    if ((t.mode[q] == HITS_EXACT) || (t.mode[q] == HITS_FROM_RETIRE)) begin
      want[4] = hit_error;
    end
    if (mask[1] && late_in_window(q, t) && !status.late) begin
      fail($sformatf("q%0d trigger %0d misses the late flag", q, t.index));
      for (int i = 0; i < late_log[q].size(); i++) begin
        if ((late_log[q][i] >= t.tag - t.window_before)
            && (late_log[q][i] <= t.tag + t.window_after)) begin
          $display("  late tag %0d reported in cycle %0d, T %0d window %0d/%0d bound %0d",
                   late_log[q][i], late_log_cycle[q][i], t.tag, t.window_before, t.window_after,
                   t.late_bound);
        end
      end
    end
    if (mask[1] && late_due_in_window(q, t) && !status.late) begin
      fail($sformatf("q%0d trigger %0d marker came before its late tag", q, t.index));
    end
    if (mask[1] && !late_in_window(
            q, t
        ) && status.late && !t.late_free[q] && !late_crowded(
            q, t
        )) begin
      fail($sformatf("q%0d trigger %0d has a late flag without a late tag", q, t.index));
    end
    if (drop_model && mask[0]) begin
      if (tag_in_window(drop_log[q], t) && !status.dropped) begin
        fail($sformatf("q%0d trigger %0d misses the dropped flag", q, t.index));
      end
      if (!tag_in_window(drop_log[q], t) && status.dropped && !tag_near(drop_log[q], t)) begin
        fail($sformatf("q%0d trigger %0d has a dropped flag without a drop", q, t.index));
      end
      mask[0] = 1'b0;
    end
    mask[1] = 1'b0;
    if (((6'(status) ^ want) & mask) != '0) begin
      fail($sformatf(
           "q%0d trigger %0d (T %0d) status %b, expected %b under mask %b",
           q,
           t.index,
           t.tag,
           6'(status),
           want,
           mask
           ));
    end
    received[q].delete();
  endtask

  function automatic stored_hit_list received_as_stored(input int q);
    stored_hit_list list;
    for (int i = 0; i < received[q].size(); i++) begin
      stored_hit h;
      h = new();
      h.hit = received[q][i];
      list.push_back(h);
    end
    return list;
  endfunction

  function automatic int count_uncorrectable(input int q, input trigger_record t);
    int first_crossing;
    int final_crossing;
    int first_entry;
    int end_entry;
    int count;
    first_crossing = t.tag - t.window_before + D;
    final_crossing = t.tag + t.window_after + D + t.late_bound;
    count = 0;
    if ((final_crossing < 0) || (final_crossing + 1 >= log_first[q].size())) begin
      return 0;
    end
    first_entry = (first_crossing < 0) ? 0 : log_first[q][first_crossing];
    end_entry   = log_first[q][final_crossing+1];
    for (int i = first_entry; i < end_entry; i++) begin
      if ((t.mode[q] == HITS_FROM_RETIRE) && (ring_log[q][i].address < t.retire_from[q])) begin
        continue;
      end
      if (ring_log[q][i].upset == 2) begin
        count++;
      end
    end
    return count;
  endfunction

  // EVENT WORD FROM A SINK
  task automatic take_event(input int q, input event_word_t word);
    if (word.code != event_code(word.data)) begin
      fail($sformatf(
           "q%0d event word %h carries code %h, expected %h",
           q,
           word.data,
           word.code,
           event_code(
               word.data
           )
           ));
    end
    if (word.data.marker) begin
      check_quadrant(q, end_marker_t'(word.data.payload));
    end else begin
      received[q].push_back(hit_t'(word.data.payload));
    end
  endtask

  // HEAD CHECK
  task automatic check_head(input entry_record e);
    if (int'(head.slot) != e.slot % TRIGGER_DEPTH) begin
      fail($sformatf("head slot %0d, expected %0d", head.slot, e.slot % TRIGGER_DEPTH));
      return;
    end
    if (head.overflow != e.overflow) begin
      fail($sformatf(
           "head slot %0d overflow %0d, expected %0d", head.slot, head.overflow, e.overflow));
      return;
    end
    if (e.overflow) begin
      if (!head.closed || (int'(head.l1id) != e.first % 4096) || (int'(head.count) != e.count)
          || (int'(head.count_ec0) != e.count_ec0) || (head.ec0_overflow != e.ec0_overflow)
          || (int'(head.trigger_type) != e.trigger_type) || head.entry_error) begin
        fail($sformatf(
             "record head l1id %0d count %0d/%0d flag %0d, expected %0d count %0d/%0d flag %0d",
             head.l1id,
             head.count,
             head.count_ec0,
             head.ec0_overflow,
             e.first,
             e.count,
             e.count_ec0,
             e.ec0_overflow
             ));
      end
      return;
    end
    // an entry may turn uncorrectable while at the head, so the flag is compared on leaving
    if (head.entry_error) begin
      return;
    end
    if ((int'(head.l1id) != e.trigger.l1id) || (int'(head.bcid) != e.trigger.bcid)
        || (int'(head.trigger_type) != e.trigger.trigger_type)
        || (int'(head.tag) != modulo(
            e.trigger.tag, TAGS
        )) || (int'(head.window_before) != e.trigger.window_before) ||
            (int'(head.window_after) != e.trigger.window_after)) begin
      fail($sformatf(
           "head trigger %0d fields l1id %0d bcid %0d tag %0d window %0d/%0d wrong",
           e.trigger.index,
           head.l1id,
           head.bcid,
           head.tag,
           head.window_before,
           head.window_after
           ));
    end
  endtask

  // Window-close and header-latency check, once per head entry.
  task automatic watch_head(input entry_record e);
    trigger_record t;
    int close_cycle;
    int due;
    if (e.overflow) begin
      return;
    end
    t = e.trigger;
    if (t.valid_cycle < 0) begin
      t.valid_cycle = cycle;
    end
    if ((t.head_expired == 0) && head.expired) begin
      fail($sformatf("head trigger %0d expired at age %0d", t.index, now_crossing() - t.tag));
    end
    if (head.closed && (t.closed_cycle < 0)) begin
      t.closed_cycle = cycle;
      close_cycle = 2 * (t.tag + t.close_age()) + 1;
      due = (close_cycle + 1 > t.valid_cycle) ? close_cycle + 1 : t.valid_cycle;
      if (!t.head_entry_error && (t.head_expired != 1) && (cycle < close_cycle + 1)) begin
        fail($sformatf(
             "head trigger %0d closed at cycle %0d, window closes at %0d",
             t.index,
             cycle,
             close_cycle
             ));
      end
      if (cycle > due + 1) begin
        fail($sformatf("head trigger %0d closed at cycle %0d, due at %0d", t.index, cycle, due));
      end
    end
  endtask

  // TRIGGER FIFO MODEL
  // Runs on the inputs the matcher saw in the cycle that just ended.
  task automatic model_fifo();
    bit entry_free;
    bit take;
    bit absorb;
    bit place;
    trigger_record t;
    entry_record e;

    busy_expected = (taken_entries() >= BUSY_OCCUPANCY) || (ring_low != '0);
    entry_free = taken_entries() < TRIGGER_DEPTH;
    take = trigger_valid;
    absorb = take && (record_valid || !entry_free);
    place = record_valid && entry_free;
    t = sent_trigger;

    if (take) begin
      expect_count[COUNT_TRIGGERS]++;
      triggers.push_back(t);
    end
    if (absorb) begin
      expect_count[COUNT_OVERFLOW_TRIGGERS]++;
      if (!record_valid) begin
        record = new();
        record.overflow = 1'b1;
        record.first = t.l1id;
        record.count = 1;
        record.count_ec0 = 0;
        record.ec0_overflow = 1'b0;
        record.trigger_type = t.trigger_type;
        record_ec0_seen = 1'b0;
        record_valid = 1'b1;
      end else if (!record_ec0_seen) begin
        record.count++;
      end else begin
        record.count_ec0++;
      end
    end
    if (place) begin
      records_seen++;
      record.slot = slot_next;
      entries.push_back(record);
      slot_next++;
      occupancy++;
      record_valid = 1'b0;
    end else if (take && !absorb) begin
      e = new();
      e.overflow = 1'b0;
      e.slot = slot_next;
      e.trigger = t;
      t.slot = slot_next;
      t.placed = 1'b1;
      entries.push_back(e);
      for (int q = 0; q < Q; q++) begin
        quadrant_queue[q].push_back(t);
      end
      slot_next++;
      occupancy++;
    end
    if (sent_ec0 && record_valid) begin
      if (!record_ec0_seen) begin
        record_ec0_seen = 1'b1;
      end else begin
        record.ec0_overflow = 1'b1;
        expect_count[COUNT_EC0_OVERFLOW]++;
      end
    end
    if (head_pop) begin
      occupancy--;
    end
  endtask

  // HEAD CONSUMER
  task automatic consume_head();
    entry_record e;
    bit          ready;
    head_pop <= 1'b0;
    if (head.valid) begin
      if (entries.size() == 0) begin
        fail("head valid with no entry in the model");
        return;
      end
      e = entries[0];
      check_head(e);
      watch_head(e);
    end
    if (head_pop) begin
      e = entries.pop_front();
      if (!e.overflow && (e.trigger.head_expired == 1) && !head.expired) begin
        fail($sformatf("head trigger %0d left without the expired flag", e.trigger.index));
      end
      if (!e.overflow && (head.entry_error != e.trigger.head_entry_error)) begin
        fail($sformatf(
             "head trigger %0d left with entry error %0d, expected %0d",
             e.trigger.index,
             head.entry_error,
             e.trigger.head_entry_error
             ));
      end
      return;
    end
    if (head_cooldown > 0) begin
      head_cooldown--;
      return;
    end
    if (!head.valid || !head.closed || head_stall || (($urandom % 100) >= head_chance)) begin
      return;
    end
    e = entries[0];
    ready = 1'b1;
    if (!e.overflow) begin
      for (int q = 0; q < Q; q++) begin
        ready &= e.trigger.marker_seen[q];
      end
    end
    if (ready) begin
      head_pop <= 1'b1;
      head_cooldown = 1;
    end
  endtask

  // EVENT FIFO SINKS
  task automatic serve_sinks();
    logic [Q-1:0] pop_next;
    pop_next = '0;
    for (int q = 0; q < Q; q++) begin
      if (event_valid[q]) begin
        sink[q].push_back(event_word[q]);
        if (sink[q].size() > EVENT_DEPTH) begin
          fail($sformatf("q%0d event FIFO written past its %0d credits", q, EVENT_DEPTH));
        end
        if (sink[q].size() > sink_peak[q]) begin
          sink_peak[q] = sink[q].size();
        end
      end
      if ((sink[q].size() != 0) && !sink_stall[q] && (($urandom % 100) < pop_chance[q])) begin
        take_event(q, sink[q].pop_front());
        pop_next[q] = 1'b1;
      end
    end
    event_pop <= pop_next;
  endtask

  // RING READS
  task automatic serve_reads();
    logic [Q-1:0] valid_next;
    hit_codeword_t [Q-1:0] data_next;
    logic [Q-1:0] ready_next;
    for (int q = 0; q < Q; q++) begin
      int distance;
      valid_next[q] = read_stage_valid[q];
      data_next[q] = read_stage_data[q];
      read_stage_valid[q] = read_valid[q] && read_ready[q];
      if (read_stage_valid[q]) begin
        reads_accepted[q]++;
        read_stage_data[q] = ring_memory[q][read_address[q]];
        distance = modulo(written[q] - int'(read_address[q]) - 1, RING_DEPTH) + 1;
        if ((written[q] == retired[q]) || (distance > written[q] - retired[q])) begin
          fail($sformatf("q%0d read of address %0d outside the live ring", q, read_address[q]));
        end
      end
      ready_next[q] = (($urandom % 100) < ready_chance) && !ready_stall[q];
    end
    read_data_valid <= valid_next;
    read_data <= data_next;
    read_ready <= ready_next;
  endtask

  // INDEX LOOKUPS
  task automatic serve_lookups();
    logic [Q-1:0] done_next;
    index_response_t [Q-1:0] response_next;
    for (int q = 0; q < Q; q++) begin
      bit grant;
      grant = (cycle % 2 == 1) && lookup_request[q] && !lookup_busy[q]
          && (($urandom % 100) < grant_chance);
      if (grant) begin
        int tag;
        tag = int'(lookup_tag[q]);
        lookup_busy[q] = 1'b1;
        lookup_done_at[q] = cycle + 1 + ($urandom % lookup_delay_max);
        lookup_answer[q] = '0;
        lookup_answer[q].pointer = RING_PTR_W'(index_pointer[q][tag]);
        lookup_answer[q].unwritten = (index_crossing[q][tag] < 0)
            || (now_crossing() - index_crossing[q][tag] >= TAGS);
        lookup_answer[q].error = lookup_error_next[q];
        lookup_error_next[q] = 1'b0;
      end else if (lookup_busy[q] && !lookup_request[q]) begin
        fail($sformatf("q%0d lookup request dropped before done", q));
      end
      if (lookup_busy[q] && (cycle == lookup_done_at[q])) begin
        lookup_busy[q] = 1'b0;
      end
      done_next[q] = lookup_busy[q] && (cycle + 1 == lookup_done_at[q]);
      response_next[q] = lookup_answer[q];
    end
    lookup_done <= done_next;
    lookup_response <= response_next;
  endtask

  // COLLECTOR AND RING WRITES
  task automatic new_hit(input int q, input int tag);
    stored_hit h;
    h = new();
    h.tag = tag;
    h.upset = 0;
    h.crossing = 0;
    h.hit.column = COLUMN_W'(4 * q + ($urandom % 4));
    h.hit.row = ROW_W'($urandom);
    h.hit.toa = TOA_W'($urandom);
    h.hit.tot = TOT_W'($urandom);
    h.hit.cal = CAL_W'($urandom);
    h.hit.tag = TAG_W'(modulo(tag, TAGS));
    pending[q].push_back(h);
  endtask

  // Reports are kept in order of their due cycle.
  task automatic report_late(input int q, input int tag, input int at_cycle);
    int position;
    position = late_due[q].size();
    while ((position > 0) && (late_due[q][position-1] > at_cycle)) begin
      position--;
    end
    late_due[q].insert(position, at_cycle);
    late_report[q].insert(position, tag);
  endtask

  task automatic collect();
    int c;
    int late_seen;
    logic [Q-1:0][RING_PTR_W-1:0] pointer_next;
    logic [Q-1:0] late_valid_next;
    logic [Q-1:0][TAG_W-1:0] late_tag_next;
    c = now_crossing();
    late_valid_next = '0;
    late_tag_next = '0;
    for (int q = 0; q < Q; q++) begin
      // index entry and lateness check at phase 0
      if (cycle % 2 == 0) begin
        index_pointer[q][c%TAGS]  = written[q] % (2 * RING_DEPTH);
        index_crossing[q][c%TAGS] = c;
        if (log_first[q].size() != c) begin
          fail("ring log out of step with the crossing count");
        end
        log_first[q].push_back(ring_log[q].size());
        late_seen = -1;
        for (int i = pending[q].size() - 1; i >= 0; i--) begin
          if (c - pending[q][i].tag > D + int'(config_bundle.late_bound)) begin
            if (pending[q][i].tag != late_seen) begin
              report_late(q, pending[q][i].tag, cycle + 1);
              late_seen = pending[q][i].tag;
            end
            pending[q].delete(i);
          end
        end
        for (int k = 0; k < 4; k++) begin
          if (($urandom % 1000) < hit_chance[q]) begin
            int tag;
            tag = c - D - ((delay_max == 0) ? 0 : ($urandom % (delay_max + 1)));
            if (tag < 0) begin
              continue;
            end
            if (($urandom % 1000) < late_chance) begin
              report_late(q, tag, 2 * (tag + D + int'(config_bundle.late_bound) + 1) + 1);
            end else begin
              new_hit(q, tag);
            end
          end
        end
      end

      // one write per cycle
      if ((pending[q].size() != 0) && (written[q] - retired[q] >= RING_DEPTH)) begin
        if (!drop_model) begin
          fail($sformatf("q%0d ring full", q));
        end
        drop_hit(q, pending[q].pop_front().tag);
      end else if (pending[q].size() != 0) begin
        stored_hit h;
        hit_codeword_t word;
        h = pending[q].pop_front();
        h.address = written[q];
        h.crossing = c;
        word = encode_hit(h.hit);
        if (($urandom % 1000) < upset_chance) begin
          int first_bit;
          int second_bit;
          h.upset = 1 + ($urandom % 2);
          first_bit = $urandom % HIT_CODEWORD_W;
          second_bit = (first_bit + 1 + ($urandom % (HIT_CODEWORD_W - 1))) % HIT_CODEWORD_W;
          word = word ^ (HIT_CODEWORD_W'(1) << first_bit);
          if (h.upset == 2) begin
            word = word ^ (HIT_CODEWORD_W'(1) << second_bit);
          end
        end
        ring_memory[q][written[q]%RING_DEPTH] = word;
        ring_log[q].push_back(h);
        written[q]++;
      end
      pointer_next[q] = RING_PTR_W'(written[q] % (2 * RING_DEPTH));

      // late reports, one per cycle
      if ((late_due[q].size() != 0) && (late_due[q][0] <= cycle + 1)) begin
        void'(late_due[q].pop_front());
        late_log[q].push_back(late_report[q][0]);
        late_log_cycle[q].push_back(cycle + 1);
        late_tag_next[q]   = TAG_W'(modulo(late_report[q].pop_front(), TAGS));
        late_valid_next[q] = 1'b1;
      end
    end
    write_pointer <= pointer_next;
    late_valid <= late_valid_next;
    late_tag <= late_tag_next;
  endtask

  // DROP TABLE OF A FULL RING
  // A drop joins the newest range when it is inside it or one crossing past it, or when no
  // entry is free. Otherwise it opens an entry.
  task automatic drop_hit(input int q, input int tag);
    int n;
    int free;
    drop_log[q].push_back(tag);
    n = drop_newest[q];
    free = -1;
    for (int r = LOSS_RANGES - 1; r >= 0; r--) begin
      if (!drop_live[q][r]) begin
        free = r;
      end
    end
    if (drop_live[q][n] && (((tag >= drop_first[q][n]) && (tag <= drop_last[q][n] + 1))
                            || (free < 0))) begin
      drop_first[q][n] = (tag < drop_first[q][n]) ? tag : drop_first[q][n];
      drop_last[q][n]  = (tag > drop_last[q][n]) ? tag : drop_last[q][n];
    end else begin
      drop_live[q][free] = 1'b1;
      drop_first[q][free] = tag;
      drop_last[q][free] = tag;
      drop_newest[q] = free;
    end
  endtask

  task automatic age_drop_table();
    loss_range_t [Q-1:0][LOSS_RANGES-1:0] ranges_next;
    for (int q = 0; q < Q; q++) begin
      int limit;
      bit apply;
      // nothing leaves before the first retire move
      limit = retire_tag_abs[q] - D;
      apply = retire_started[q] && (cycle % 2 == 0);
      for (int r = 0; r < LOSS_RANGES; r++) begin
        if (apply && drop_live[q][r] && (drop_last[q][r] < limit)) begin
          drop_live[q][r] = 1'b0;
        end else if (apply && drop_live[q][r] && (drop_first[q][r] < limit)) begin
          drop_first[q][r] = limit;
        end
        ranges_next[q][r].valid = drop_live[q][r];
        ranges_next[q][r].first = TAG_W'(modulo(drop_first[q][r], TAGS));
        ranges_next[q][r].last  = TAG_W'(modulo(drop_last[q][r], TAGS));
      end
    end
    if (drop_model) begin
      drop_ranges <= ranges_next;
    end
  endtask

  // RETIREMENT
  // Every other crossing the retire pointer moves to the index entry of the oldest of the
  // retention horizon, the engine hold and the matcher's guard, as the ring-buffer manager does.
  // A hold or guard older than the expiry age counts as that age. The retention takes LATENCY as
  // sampled in the last strobe cycle, a cycle late. The retire crossing only moves forward, and
  // until its first move it reads D + 1 crossings ahead of the tag.
  task automatic retire();
    int c;
    int retention;
    int target;
    int hold_age;
    int guard_age;
    int shown;  // retire crossing shown to the matcher
    logic [Q-1:0][RING_PTR_W-1:0] pointer_next;
    logic [Q-1:0][TAG_W-1:0] crossing_next;
    c = now_crossing();
    retention = retire_latency + 2 * 7 + int'(config_bundle.search_late_bound) + D + 2;
    for (int q = 0; q < Q; q++) begin
      if (retire_override[q]) begin
        retired[q] = retire_override_to[q];
      end else if ((cycle % 4) == 1) begin
        target   = c - retention;
        hold_age = (age_of(hold_tag[q]) > EXPIRY_AGE) ? EXPIRY_AGE : age_of(hold_tag[q]);
        if (hold_valid[q] && (c - hold_age < target)) begin
          target = c - hold_age;
        end
        guard_age = (age_of(guard_tag) > EXPIRY_AGE) ? EXPIRY_AGE : age_of(guard_tag);
        if (guard_valid && (c - guard_age < target)) begin
          target = c - guard_age;
        end
        if ((target >= 0) && (index_crossing[q][target%TAGS] == target)) begin
          int moved;
          moved = written[q] - modulo(written[q] - index_pointer[q][target%TAGS], 2 * RING_DEPTH);
          if (moved > retired[q]) begin
            retired[q] = moved;
          end
          if (!retire_started[q] || (target > retire_tag_abs[q])) begin
            retire_tag_abs[q] = target;
          end
          retire_started[q] = 1'b1;
        end
      end
      shown = retire_started[q] ? retire_tag_abs[q] : crossing_of(cycle + 1) + D + 1;
      pointer_next[q] = RING_PTR_W'(retired[q] % (2 * RING_DEPTH));
      crossing_next[q] = TAG_W'(modulo(shown, TAGS));
    end
    retire_pointer  <= pointer_next;
    retire_crossing <= crossing_next;
    retire_latency = latency_sample;
    if (cycle % 2 == 0) begin
      latency_sample = int'(config_bundle.latency);
    end
  endtask

  // SEARCHES
  // Each engine writes one end marker per trigger entry. An engine left behind a freed slot would
  // search the trigger written there a second time.
  logic [Q-1:0] engine_marker;
  fv_matcher_pkg::entry_view_t [Q-1:0] engine_entry;
  logic [Q-1:0][POINTER_W-1:0] engine_pointer;

  for (genvar q = 0; q < Q; q++) begin : g_engine_probe
    assign engine_marker[q]  = u_dut.g_quadrant[q].u_engine.marker_write;
    assign engine_entry[q]   = u_dut.g_quadrant[q].u_engine.entry_r;
    assign engine_pointer[q] = u_dut.g_quadrant[q].u_engine.control_r.pointer;
  end

  // An entry the builder has popped stays taken until every engine has passed it. Engines skip
  // overflow records without a marker, so their pointers are read directly.
  function automatic int taken_entries();
    int taken;
    taken = occupancy;
    for (int q = 0; q < Q; q++) begin
      int lag;
      lag = modulo(slot_next - int'(engine_pointer[q]), 2 * TRIGGER_DEPTH);
      if (lag > taken) begin
        taken = lag;
      end
    end
    return taken;
  endfunction

  // No entry may be written while an engine is still on the entry of the previous lap.
  logic                 fifo_entry_write;
  logic [POINTER_W-1:0] fifo_write_pointer;

  assign fifo_entry_write   = u_dut.entry_write;
  assign fifo_write_pointer = u_dut.fifo_write_pointer;

  task automatic watch_reuse();
    for (int q = 0; q < Q; q++) begin
      if (fifo_entry_write
          && (POINTER_W'(fifo_write_pointer - engine_pointer[q]) == POINTER_W'(TRIGGER_DEPTH))) begin
        fail($sformatf(
             "slot %0d written again while q%0d is still on it",
             fifo_write_pointer % TRIGGER_DEPTH,
             q
             ));
      end
    end
  endtask

  task automatic watch_searches();
    for (int q = 0; q < Q; q++) begin
      int key;
      if (!engine_marker[q] || engine_entry[q].error) begin
        continue;
      end
      key = int'(engine_entry[q].data.l1id) * TAGS + int'(engine_entry[q].data.tag);
      if (searched[q].exists(key)) begin
        fail($sformatf(
             "q%0d searched the trigger with L1ID %0d and T %0d twice",
             q,
             engine_entry[q].data.l1id,
             engine_entry[q].data.tag
             ));
      end
      searched[q][key] = 1'b1;
    end
  endtask

  // TRIGGER AND EC0 DRIVE
  // The acceptance pulse carries T to the matcher accept_lead cycles ahead of the FIFO write, as
  // the stages of the timing unit delay the trigger and EC0 alike. The entry takes the window and
  // late bound in force at the write.
  task automatic drive_trigger();
    trigger_valid <= 1'b0;
    ec0 <= 1'b0;
    accepted <= 1'b0;
    sent_trigger = null;
    sent_ec0 = 1'b0;
    if (send_request && (crossing_of(cycle + 1) != last_trigger_crossing)) begin
      trigger_record t;
      t = new();
      t.tag = send_at_tag ? send_tag : crossing_of(cycle + 1) - send_age;
      t.l1id = l1id_next;
      t.bcid = modulo(t.tag * 7 + bcid_seed, 3564);
      t.trigger_type = send_type;
      t.accept_cycle = cycle + 1;
      accepted <= 1'b1;
      accepted_tag <= TAG_W'(modulo(t.tag, TAGS));
      accept_queue.push_back(t);
      accept_due.push_back(cycle + 1 + accept_lead);
      l1id_next = (l1id_next + 1) % 4096;
      last_trigger_crossing = crossing_of(cycle + 1);
      send_request = 1'b0;
    end
    if (send_ec0) begin
      accept_queue.push_back(null);
      accept_due.push_back(cycle + 1 + accept_lead);
      l1id_next = 0;
      send_ec0  = 1'b0;
    end
    while ((accept_due.size() != 0) && (accept_due[0] == cycle + 1)) begin
      trigger_record t;
      void'(accept_due.pop_front());
      t = accept_queue.pop_front();
      if (t == null) begin
        ec0 <= 1'b1;
        sent_ec0 = 1'b1;
        continue;
      end
      t.index = triggers.size();
      t.window_before = int'(config_bundle.window_before);
      t.window_after = int'(config_bundle.window_after);
      t.late_bound = int'(config_bundle.search_late_bound);
      trigger_valid <= 1'b1;
      trigger.trigger_type <= 2'(t.trigger_type);
      trigger.tag <= TAG_W'(modulo(t.tag, TAGS));
      trigger.l1id <= L1ID_W'(t.l1id);
      trigger.bcid <= BCID_W'(t.bcid);
      sent_trigger = t;
    end
  endtask

  // RESET RELEASE
  // The chains release one cycle ahead of the reset they drive. The sequence changes hold_reset
  // and copy_reset between edges only, so their value now is the reset of the next cycle.
  assign release_tmr_n = hold_reset ? '0 : ~copy_reset;

  // CYCLE PROCESS
  // Runs at every edge on the values of the cycle that just ended and drives the next cycle.
  int next_cycle;
  int next_crossings;
  int reset_cycles;

  task automatic drive_idle();
    trigger_valid <= 1'b0;
    ec0 <= 1'b0;
    accepted <= 1'b0;
    lookup_done <= '0;
    read_data_valid <= '0;
    late_valid <= '0;
    event_pop <= '0;
    head_pop <= 1'b0;
    write_pointer <= '0;
    retire_pointer <= '0;
    retire_crossing <= '0;
    ring_low <= '0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reset_cycles++;
        if ((reset_cycles > 1) && ((read_valid != '0) || (lookup_request != '0)
                                   || (event_valid != '0) || head.valid || busy
                                   || (count_steps != '0))) begin
          fail("matcher active during reset");
        end
        reset_model();
        drive_idle();
        // a trigger may be waiting to enter in the first cycle after reset
        cycle = -1;
        if (!hold_reset) begin
          drive_trigger();
        end else if (send_request) begin
          trigger_valid <= 1'b1;
          trigger <= '{trigger_type: TRIGGER_EXTERNAL, tag: '0, l1id: '0, bcid: '0};
          accepted <= 1'b1;
        end
        next_cycle = 0;
      end else begin
        reset_cycles = 0;
        for (int k = 0; k < COUNTERS; k++) begin
          counted[k] += int'(count_steps[k]);
        end
        if (busy_known && (busy != busy_expected)) begin
          fail($sformatf("busy %0d, expected %0d", busy, busy_expected));
        end
        watch_reuse();
        model_fifo();
        watch_searches();
        busy_known = 1'b1;
        serve_sinks();
        consume_head();
        serve_reads();
        serve_lookups();
        collect();
        retire();
        age_drop_table();
        drive_trigger();
        ring_low <= ring_low_random ? Q'(($urandom % 100) < 3 ? (1 << ($urandom % Q)) : 0) : '0;
        next_cycle = cycle + 1;
      end
      if (hold_reset) begin
        next_cycle = 0;
        if (rst_n) begin
          trigger_valid <= 1'b0;
          ec0 <= 1'b0;
        end
      end
      rst_n <= !hold_reset;
      rst_tmr_n <= hold_reset ? '0 : ~copy_reset;
      timebase.phase0 <= (next_cycle % 2) == 0;
      timebase.tag <= TAG_W'(crossing_of(next_cycle) % TAGS);
      // The time base counts the first crossing after reset, crossing 0 here, as 1.
      next_crossings = crossing_of(next_cycle) + 1;
      timebase.crossings <= CROSSINGS_W'((next_crossings > TAGS) ? TAGS : next_crossings);
      cycle = next_cycle;
    end
  end

  // TEST SEQUENCE HELPERS
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_crossing(input int crossing);
    while (now_crossing() < crossing) begin
      @(negedge clk);
    end
  endtask

  // Sends one trigger whose T is `age` crossings before its acceptance crossing.
  task automatic send_trigger(input int age, input int trigger_type = int'(TRIGGER_EXTERNAL));
    int taken;
    @(negedge clk);
    taken = triggers.size();
    send_age = age;
    send_type = trigger_type;
    send_request = 1'b1;
    while (triggers.size() == taken) begin
      @(negedge clk);
    end
  endtask

  task automatic send_ec0_command();
    @(negedge clk);
    send_ec0 = 1'b1;
    while (send_ec0) begin
      @(negedge clk);
    end
  endtask

  function automatic trigger_record last_trigger();
    return triggers[triggers.size()-1];
  endfunction

  task automatic set_window(input int crossings_before, input int crossings_after);
    config_bundle.window_before = WINDOW_W'(crossings_before);
    config_bundle.window_after  = WINDOW_W'(crossings_after);
  endtask

  task automatic set_late_bound(input int bound);
    config_bundle.late_bound = LATE_BOUND_W'(bound);
    config_bundle.search_late_bound = LATE_BOUND_W'(bound);
  endtask

  task automatic default_knobs();
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 300;
      pop_chance[q] = 70;
      sink_stall[q] = 1'b0;
      ready_stall[q] = 1'b0;
      sink_peak[q] = 0;
      reads_accepted[q] = 0;
      drop_ranges[q] = '0;
    end
    delay_max = 1;
    late_chance = 0;
    upset_chance = 0;
    head_chance = 60;
    head_stall = 1'b0;
    ready_chance = 85;
    grant_chance = 80;
    lookup_delay_max = 3;
    ring_low_random = 1'b0;
    copy_reset = '0;
    drop_model = 1'b0;
    accept_lead = 4;
    send_at_tag = 1'b0;
    config_bundle = '0;
    config_bundle.latency = LATENCY_W'(20);
    set_window(1, 1);
    set_late_bound(2);
    for (int k = 0; k < COUNTERS; k++) begin
      counted[k] = 0;
      expect_count[k] = 0;
      count_checked[k] = 1'b1;
    end
    hits_checked = 0;
    shared_hits  = 0;
    records_seen = 0;
  endtask

  // A test starts from reset with default knobs.
  task automatic begin_test(input string name, input int seed = 0);
    test_name = name;
    errors = 0;
    test_count++;
    void'($urandom((seed != 0) ? seed : 1000 + test_count));
    @(negedge clk);
    hold_reset = 1'b1;
    default_knobs();
    wait_cycles(4);
    hold_reset = 1'b0;
    @(negedge clk);
  endtask

  function automatic bit model_idle();
    if ((entries.size() != 0) || record_valid || send_request || send_ec0
        || (accept_queue.size() != 0)) begin
      return 1'b0;
    end
    for (int q = 0; q < Q; q++) begin
      if ((sink[q].size() != 0) || (quadrant_queue[q].size() != 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int drops_seen();
    int count;
    count = 0;
    for (int q = 0; q < Q; q++) begin
      count += drop_log[q].size();
    end
    return count;
  endfunction

  function automatic int lates_seen();
    int count;
    count = 0;
    for (int q = 0; q < Q; q++) begin
      count += late_log[q].size();
    end
    return count;
  endfunction

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (!model_idle() && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    if (!model_idle()) begin
      fail($sformatf(
           "watchdog: not idle after %0d cycles (%0d entries, head valid %0d)",
           limit,
           entries.size(),
           head.valid
           ));
    end
  endtask

  // Waits for every trigger to be framed, then checks the counters.
  task automatic end_test(input int limit = 20000);
    wait_idle(limit);
    wait_cycles(4);
    for (int k = 0; k < COUNTERS; k++) begin
      counter_e counter;
      counter = counter_e'(k);
      if (count_checked[k] && (counted[k] != expect_count[k])) begin
        fail($sformatf(
             "counter %s stepped %0d times, expected %0d",
             counter.name(),
             counted[k],
             expect_count[k]
             ));
      end
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d triggers, %0d hits checked, %0d records, %0d drops, %0d late tags)",
               test_name, triggers.size(), hits_checked, records_seen, drops_seen(), lates_seen());
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // SCENARIOS
  task automatic test_one_trigger();
    begin_test("one trigger");
    wait_crossing(40);
    send_trigger(20);
    wait_idle(2000);
    if (hits_checked == 0) begin
      fail("the trigger found no hits");
    end
    end_test();
  endtask

  task automatic test_overlapping_windows();
    begin_test("back-to-back triggers with overlapping windows");
    set_window(3, 3);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 450;
    end
    wait_crossing(40);
    for (int k = 0; k < 6; k++) begin
      send_trigger(20);
    end
    wait_idle(4000);
    if (shared_hits == 0) begin
      fail("no hit reached more than one trigger");
    end
    end_test();
  endtask

  task automatic test_tag_wrap();
    begin_test("windows straddling the tag wrap");
    set_window(3, 2);
    wait_crossing(TAGS + 20 - 4);
    for (int k = 0; k < 8; k++) begin
      send_trigger(20);
    end
    wait_crossing(TAGS + 60);
    end_test();
  endtask

  task automatic test_empty_window();
    begin_test("empty windows are not expired");
    wait_crossing(30);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 0;
    end
    wait_crossing(110);
    for (int q = 0; q < Q; q++) begin
      if (retired[q] != written[q]) begin
        fail($sformatf("q%0d ring not drained before the empty window", q));
      end
    end
    send_trigger(20);
    send_trigger(20);
    wait_crossing(130);
    end_test();
  endtask

  // The window range is empty and the retire pointer already lies past it.
  task automatic test_empty_retired();
    int first_crossing;
    begin_test("empty window behind the retire pointer");
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 0;
    end
    wait_crossing(60);
    first_crossing = now_crossing();
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 600;
    end
    wait_crossing(first_crossing + 12);
    for (int q = 0; q < Q; q++) begin
      retire_override_to[q] = written[q];
      retire_override[q] = 1'b1;
    end
    // T - before + D .. T + after + D + L lies in the empty stretch
    send_trigger(now_crossing() + 1 - (first_crossing - 8));
    wait_idle(2000);
    for (int q = 0; q < Q; q++) begin
      retire_override[q] = 1'b0;
    end
    end_test();
  endtask

  task automatic test_start_retired();
    trigger_record t;
    begin_test("retired start is clamped and flagged");
    set_window(2, 2);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 600;
    end
    wait_crossing(60);
    // the lookups take at least a crossing, so the retire pointer moves before the compare
    send_trigger(20);
    t = last_trigger();
    retire_override_to[0] = log_first_address(0, t.tag - t.window_before + D) + 2;
    retire_override[0] = 1'b1;
    t.mode[0] = HITS_FROM_RETIRE;
    t.retire_from[0] = retire_override_to[0];
    t.status[0][2] = 1'b1;
    wait_idle(2000);
    retire_override[0] = 1'b0;
    expect_count[COUNT_EXPIRED_TRIGGERS] = 1;
    end_test();
  endtask

  function automatic int log_first_address(input int q, input int crossing);
    int i;
    i = log_first[q][crossing];
    return (i < ring_log[q].size()) ? ring_log[q][i].address : written[q];
  endfunction

  task automatic test_end_retired();
    trigger_record t;
    begin_test("retired end gives an empty expired result");
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 600;
    end
    wait_crossing(60);
    // retire pointer exactly on end = index[T + after + D + L + 1]
    send_trigger(20);
    t = last_trigger();
    retire_override_to[1] = log_first_address(1, t.tag + t.close_age());
    retire_override[1] = 1'b1;
    t.mode[1] = HITS_NONE;
    t.status[1][2] = 1'b1;
    wait_idle(2000);
    retire_override[1] = 1'b0;
    expect_count[COUNT_EXPIRED_TRIGGERS] = 1;
    end_test();
  endtask

  // Bits flipped in stored hits of a window before the engines read it.
  task automatic test_hit_upsets();
    trigger_record t;
    int index;
    begin_test("single and double upsets in stored hits");
    set_window(2, 2);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 600;
    end
    wait_crossing(60);
    send_trigger(20);
    t = last_trigger();
    for (int q = 0; q < 3; q++) begin
      index = log_first[q][t.tag-t.window_before+D] + 1;
      if (index >= ring_log[q].size()) begin
        fail("no hit to upset");
        continue;
      end
      // q0 one data bit, q1 one code bit, q2 two data bits
      ring_log[q][index].upset = (q == 2) ? 2 : 1;
      ring_memory[q][ring_log[q][index].address%RING_DEPTH] ^=
          (q == 1) ? HIT_CODEWORD_W'(1 << 2) : (q == 0) ? HIT_CODEWORD_W'(1 << 20) :
          HIT_CODEWORD_W'(64'h0000_0000_0010_0100);
    end
    wait_idle(2000);
    wait_cycles(4);
    if ((counted[COUNT_HIT_UNCORRECTABLE] == 0) || (counted[COUNT_HIT_CORRECTED] < 2)) begin
      fail($sformatf(
           "upsets not all read: %0d corrected, %0d uncorrectable",
           counted[COUNT_HIT_CORRECTED],
           counted[COUNT_HIT_UNCORRECTABLE]
           ));
    end
    end_test();
  endtask

  // A window that reaches back before the reset finds its index entries unwritten and is
  // reported expired. Only an uncorrectable entry gives an index error.
  task automatic test_index_errors();
    trigger_record t;
    int reads_before;
    begin_test("uncorrectable and unwritten index entries");
    // Right after reset none of the window's index entries is written. The RAM holds no valid
    // code there, so q0 also finds its first entry uncorrectable.
    lookup_error_next[0] = 1'b1;
    wait_cycles(1);
    send_trigger(20);
    t = last_trigger();
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_NONE;
      t.status[q][2] = 1'b1;
    end

    // the end entry is written, the start entry is not
    set_window(7, 1);
    wait_crossing(12);
    send_trigger(now_crossing() - 1);
    t = last_trigger();
    if ((t.tag - t.window_before + D >= 0) || (t.tag < 0)) begin
      fail($sformatf("trigger with T %0d does not straddle the reset", t.tag));
    end
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_NONE;
      t.status[q][2] = 1'b1;
    end
    expect_count[COUNT_EXPIRED_TRIGGERS] = 2;
    wait_idle(2000);
    for (int q = 0; q < Q; q++) begin
      if (reads_accepted[q] != 0) begin
        fail($sformatf("q%0d read the ring for a window with an unwritten index entry", q));
      end
    end

    set_window(1, 1);
    wait_crossing(60);
    reads_before = reads_accepted[3];
    lookup_error_next[3] = 1'b1;
    send_trigger(20);
    t = last_trigger();
    t.mode[3] = HITS_NONE;
    t.status[3][3] = 1'b1;
    wait_idle(2000);
    if (reads_accepted[3] != reads_before) begin
      fail("q3 read the ring for a trigger with an index error");
    end
    end_test();
  endtask

  task automatic test_overflow_record();
    begin_test("full trigger FIFO and overflow record");
    head_stall = 1'b1;
    wait_crossing(30);
    for (int k = 0; k < TRIGGER_DEPTH + 3; k++) begin
      send_trigger(20);
      if (k == BUSY_OCCUPANCY - 2) begin
        wait_cycles(3);
        if (busy) begin
          fail("busy below three-quarters full");
        end
      end
      if (k == BUSY_OCCUPANCY - 1) begin
        wait_cycles(3);
        if (!busy) begin
          fail("busy not raised at three-quarters full");
        end
      end
    end
    wait_crossing(now_crossing() + 30);
    if (!record_valid || (record.count != 3)) begin
      fail("model holds no record of three triggers");
    end
    head_stall = 1'b0;
    send_trigger(20);
    send_trigger(20);
    end_test();
  endtask

  task automatic test_record_ec0();
    begin_test("overflow record across EC0");
    head_stall = 1'b1;
    wait_crossing(30);
    l1id_next = 45;
    for (int k = 0; k < TRIGGER_DEPTH; k++) begin
      send_trigger(20);
    end
    send_trigger(20);  // L1ID 77 into the record
    send_ec0_command();
    send_trigger(20);  // L1ID 0
    send_trigger(20);  // L1ID 1
    wait_crossing(now_crossing() + 4);
    if (!record_valid || (record.first != 77) || (record.count != 1) || (record.count_ec0 != 2))
    begin
      fail("model record is not 77 then 0, 1");
    end
    head_stall = 1'b0;
    wait_crossing(now_crossing() + 4);
    send_trigger(20);
    end_test();

    begin_test("second EC0 before the record is placed");
    head_stall = 1'b1;
    wait_crossing(30);
    for (int k = 0; k < TRIGGER_DEPTH + 1; k++) begin
      send_trigger(20);
    end
    send_ec0_command();
    send_trigger(20);
    send_ec0_command();
    send_trigger(20);
    wait_crossing(now_crossing() + 4);
    if (!record_valid || !record.ec0_overflow) begin
      fail("model record does not carry the EC0 overflow flag");
    end
    head_stall = 1'b0;
    end_test();
  endtask

  task automatic test_busy();
    begin_test("busy from occupancy and ring level");
    head_stall = 1'b1;
    ring_low_random = 1'b1;
    wait_crossing(30);
    for (int k = 0; k < BUSY_OCCUPANCY + 2; k++) begin
      send_trigger(20);
    end
    wait_crossing(now_crossing() + 20);
    head_stall = 1'b0;
    wait_crossing(now_crossing() + 100);
    ring_low_random = 1'b0;
    end_test();
  endtask

  // Quadrant 0 cannot write its event FIFO until the triggers have aged past 960 crossings. Its
  // hold stays valid meanwhile and, once past the expiry age, moves on with the crossing.
  task automatic test_expiry();
    trigger_record group[$];
    int words;
    int hold_age;
    int hold_peak;
    bit hold_dropped;
    bit sticky_seen;
    bit blocked;
    begin_test("expiry at age 960");
    set_window(7, 7);
    hit_chance[0] = 700;
    wait_crossing(40);
    sink_stall[0] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      send_trigger(20);
      group.push_back(last_trigger());
    end
    wait_crossing(120);
    hit_chance[0] = 100;

    // expectations for quadrant 0 from the event FIFO capacity
    words = 0;
    blocked = 1'b0;
    foreach (group[k]) begin
      stored_hit list[$];
      bit hit_error;
      int corrected;
      expected_hits(0, group[k], list, hit_error, corrected);
      group[k].head_expired = 1;
      if (blocked) begin
        group[k].mode[0] = HITS_NONE;
        group[k].status[0][2] = 1'b1;
        group[k].status_mask[0] = 6'b000100;
      end else if (words + list.size() + 1 > EVENT_DEPTH) begin
        if (words + list.size() > EVENT_DEPTH) begin
          group[k].mode[0] = HITS_PREFIX;
          group[k].status[0][2] = 1'b1;
          group[k].status_mask[0] = 6'b000100;
        end
        blocked = 1'b1;
      end
      words += list.size() + 1;
    end
    if (!blocked) begin
      fail("quadrant 0 never ran out of credits");
    end
    expect_count[COUNT_EXPIRED_TRIGGERS] = group.size();

    // hold kept, sticky bit set around age 960
    hold_peak = 0;
    hold_dropped = 1'b0;
    sticky_seen = 1'b0;
    while (now_crossing() < group[0].tag + EXPIRY_AGE + 20) begin
      @(negedge clk);
      hold_age = age_of(hold_tag[0]);
      if (!hold_valid[0]) begin
        hold_dropped = 1'b1;
      end else if (hold_age > hold_peak) begin
        hold_peak = hold_age;
      end
      if (!sticky_seen
          && u_dut.u_fifo.u_entries.memory[group[0].slot%TRIGGER_DEPTH][EXPIRED_BIT]) begin
        sticky_seen = 1'b1;
        if ((now_crossing() - group[0].tag < EXPIRY_AGE)
            || (now_crossing() - group[0].tag > EXPIRY_AGE + 17)) begin
          fail($sformatf("sticky expired bit set at age %0d", now_crossing() - group[0].tag));
        end
      end
    end
    if (!sticky_seen) begin
      fail("sweep never set the expired bit");
    end
    if (hold_dropped) begin
      fail("quadrant 0 released its hold while a trigger was unfinished");
    end
    // the hold steps to 961 with the crossing and is pulled back to 960 in the next cycle
    if ((hold_peak < EXPIRY_AGE) || (hold_peak > EXPIRY_AGE + 1)) begin
      fail($sformatf("quadrant 0 hold reached age %0d", hold_peak));
    end
    count_checked[COUNT_HIT_CORRECTED] = 1'b0;
    count_checked[COUNT_HIT_UNCORRECTABLE] = 1'b0;
    sink_stall[0] = 1'b0;
    end_test();
  endtask

  task automatic test_late_table();
    trigger_record t;
    int c;
    begin_test("late-loss table overlap");
    set_window(1, 1);
    wait_crossing(60);
    // late tag inside the window for q1, just outside it for q2 and q3
    send_trigger(20);
    t = last_trigger();
    report_late(1, t.tag, cycle + 1);
    report_late(2, t.tag + 2, cycle + 1);
    report_late(3, t.tag - 2, cycle + 1);
    wait_crossing(now_crossing() + 10);

    // self-trigger whose window tags turn late after it arrived, reported three cycles late
    set_late_bound(4);
    send_trigger(2, int'(TRIGGER_SELF));
    t = last_trigger();
    report_late(0, t.tag + 1, 2 * (t.tag + 1 + D + 4 + 1) + 3);
    report_late(1, t.tag - 1, 2 * (t.tag - 1 + D + 4 + 1) + 3);
    wait_crossing(now_crossing() + 30);
    if (u_dut.late_ranges[0] == '0) begin
      fail("q0 late tag not entered");
    end

    // last window tag reported four cycles after it turned late, the latest the tables wait for
    send_trigger(2, int'(TRIGGER_SELF));
    t = last_trigger();
    report_late(2, t.tag + 1, 2 * (t.tag + 1 + D + 4 + 1) + 4);
    report_late(3, t.tag + 1, 2 * (t.tag + 1 + D + 4 + 1) + 4);
    wait_crossing(now_crossing() + 30);

    // four separate episodes fill the table, a fifth older tag widens the newest range
    c = now_crossing();
    for (int k = 0; k < 4; k++) begin
      report_late(2, c - 20 + 4 * k, cycle + 1 + k);
    end
    report_late(2, c - 24, cycle + 6);
    wait_cycles(10);
    if (u_dut.late_ranges[2][u_dut.g_quadrant[2].u_late_table.table_r.newest].first
        != TAG_W'(c - 24)) begin
      fail("fifth late episode did not widen the newest range");
    end

    // ranges leave once the retire crossing passes them
    wait_crossing(now_crossing() + 80);
    for (int q = 0; q < Q; q++) begin
      for (int r = 0; r < LOSS_RANGES; r++) begin
        if (u_dut.late_ranges[q][r].valid) begin
          fail($sformatf("q%0d late range %0d still live", q, r));
        end
      end
    end
    end_test();
  endtask

  task automatic test_drop_ranges();
    trigger_record t;
    int c;
    begin_test("drop-range overlap");
    set_window(2, 1);
    wait_crossing(60);
    send_trigger(20);
    t = last_trigger();
    c = t.tag;
    drop_ranges[0][2] = '{valid: 1'b1, first: TAG_W'(c - 6), last: TAG_W'(c - 3)};
    drop_ranges[1][0] = '{valid: 1'b1, first: TAG_W'(c + 1), last: TAG_W'(c + 1)};
    drop_ranges[2][3] = '{valid: 1'b1, first: TAG_W'(c - 9), last: TAG_W'(c + 9)};
    drop_ranges[3][1] = '{valid: 1'b1, first: TAG_W'(c + 2), last: TAG_W'(c + 5)};
    drop_ranges[3][2] = '{valid: 1'b0, first: TAG_W'(c - 1), last: TAG_W'(c)};
    t.status[1][0] = 1'b1;
    t.status[2][0] = 1'b1;
    wait_idle(2000);
    for (int q = 0; q < Q; q++) begin
      drop_ranges[q] = '0;
    end
    end_test();
  endtask

  task automatic test_credit_exhaustion();
    begin_test("event FIFO credit exhaustion");
    set_window(7, 7);
    hit_chance[2] = 700;
    wait_crossing(40);
    sink_stall[2] = 1'b1;
    for (int k = 0; k < 5; k++) begin
      send_trigger(20);
    end
    wait_crossing(now_crossing() + 150);
    if (sink_peak[2] != EVENT_DEPTH) begin
      fail($sformatf("q2 event FIFO peaked at %0d entries", sink_peak[2]));
    end
    sink_stall[2] = 1'b0;
    end_test();
  endtask

  task automatic test_entry_upsets();
    trigger_record t;
    int slot;
    logic [TRIGGER_WORD_W-1:0] original;
    begin_test("single upset in a trigger FIFO entry");
    head_stall = 1'b1;
    wait_crossing(40);
    send_trigger(2, int'(TRIGGER_SELF));
    t = last_trigger();
    wait_cycles(3);
    slot = t.slot % TRIGGER_DEPTH;
    original = u_dut.u_fifo.u_entries.memory[slot];
    u_dut.u_fifo.u_entries.memory[slot][TRIGGER_CODE_W+40] ^= 1'b1;
    wait_cycles(2 * TRIGGER_DEPTH + 2);
    if (u_dut.u_fifo.u_entries.memory[slot] != original) begin
      fail("sweep did not repair the entry");
    end
    head_stall = 1'b0;
    expect_count[COUNT_ENTRY_CORRECTED] = 1;
    end_test();

    // engines waiting for the window to close see the entry turn uncorrectable
    begin_test("double upset in a trigger FIFO entry");
    head_stall = 1'b1;
    wait_crossing(40);
    send_trigger(2, int'(TRIGGER_SELF));
    t = last_trigger();
    wait_cycles(3);
    double_upset(t);
    send_trigger(20);
    wait_cycles(10 * TRIGGER_DEPTH);
    head_stall = 1'b0;
    expect_count[COUNT_ENTRY_UNCORRECTABLE] = 1;
    end_test();

    // engines still busy with the trigger ahead find the entry uncorrectable when they reach it
    begin_test("double upset in a queued trigger FIFO entry");
    set_window(5, 5);
    wait_crossing(40);
    send_trigger(20);
    send_trigger(20);
    t = last_trigger();
    wait_cycles(3);
    double_upset(t);
    expect_count[COUNT_ENTRY_UNCORRECTABLE] = 1;
    end_test();

    // a search in progress stops when its entry turns uncorrectable
    begin_test("double upset in a trigger FIFO entry under search");
    set_window(5, 5);
    ready_chance = 4;
    wait_crossing(40);
    send_trigger(20);
    t = last_trigger();
    while (u_dut.g_quadrant[0].u_engine.control_r.state != fv_matcher_pkg::ENGINE_READ) begin
      @(negedge clk);
    end
    double_upset(t);
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_ANY;
      t.status_mask[q] = 6'b100000;
    end
    count_checked[COUNT_HIT_CORRECTED] = 1'b0;
    expect_count[COUNT_ENTRY_UNCORRECTABLE] = 1;
    end_test();
  endtask

  // An uncorrectable entry is passed on at once, flagged, without waiting for its window. The
  // window here closes some 50 cycles after acceptance. The head shows the error after its read
  // and decode registers, so it must be closed within four cycles of the upset. The flipped bits
  // lie in the L1ID and the BCID, so that the raw fields still give an open window.
  task automatic test_uncorrectable_closes_at_once();
    localparam int CLOSE_LIMIT = 4;
    trigger_record t;
    int window_close;
    int upset_cycle;
    int closed_cycle;
    int pop_cycle;
    begin_test("uncorrectable entry closed at once");
    set_window(7, 7);
    set_late_bound(15);
    for (int q = 0; q < Q; q++) begin
      pop_chance[q] = 100;
    end
    head_stall  = 1'b1;
    head_chance = 100;
    wait_crossing(40);
    send_trigger(0);
    t = last_trigger();
    window_close = 2 * (t.tag + t.close_age()) + 1;
    wait_cycles(6);
    if (!head.valid || head.closed || head.entry_error) begin
      fail("the trigger is not waiting open at the head");
    end

    double_upset(t, 50, 40);
    upset_cycle  = cycle;
    closed_cycle = -1;
    while ((closed_cycle < 0) && (cycle < upset_cycle + CLOSE_LIMIT)) begin
      @(negedge clk);
      if (head.valid && head.closed && head.entry_error) begin
        closed_cycle = cycle;
      end
    end
    if (closed_cycle < 0) begin
      fail($sformatf("uncorrectable head not closed within %0d cycles of the upset", CLOSE_LIMIT));
    end

    // the frame goes out before the window would have closed
    head_stall = 1'b0;
    pop_cycle  = -1;
    while ((pop_cycle < 0) && (cycle < window_close)) begin
      @(negedge clk);
      if (entries.size() == 0) begin
        pop_cycle = cycle;
      end
    end
    if (pop_cycle < 0) begin
      fail("uncorrectable entry still at the head when its window closed");
    end
    expect_count[COUNT_ENTRY_UNCORRECTABLE] = 1;
    end_test();
  endtask

  // Quadrant 0 finishes the search of an empty window whose crossing lost a hit to a full ring
  // and turned late, then waits for a credit to write its marker. The hold ages past 960 and
  // retirement lets both loss ranges leave, so the flags must have been read before. The filler
  // trigger and the empty triggers behind it fill the event FIFO to exactly its depth.
  task automatic test_loss_flags_kept_past_expiry();
    trigger_record group[$];
    trigger_record t;
    stored_hit list[$];
    bit hit_error;
    int corrected;
    int empty_triggers;
    begin_test("loss flags kept while a marker waits past expiry");
    set_window(7, 7);
    sink_stall[0] = 1'b1;
    wait_crossing(60);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 0;
    end
    send_trigger(30);
    t = last_trigger();
    group.push_back(t);
    expected_hits(0, t, list, hit_error, corrected);
    empty_triggers = EVENT_DEPTH - 1 - list.size();
    if ((list.size() == 0) || (empty_triggers < 1)) begin
      fail($sformatf("filler trigger holds %0d hits of quadrant 0", list.size()));
    end

    // empty windows, one marker word each
    set_window(1, 1);
    wait_crossing(100);
    for (int k = 0; k < empty_triggers; k++) begin
      send_trigger(20);
      group.push_back(last_trigger());
    end

    wait_crossing(now_crossing() + 3);
    drop_model = 1'b1;
    send_trigger(20);
    t = last_trigger();
    group.push_back(t);
    drop_hit(0, t.tag);
    report_late(0, t.tag, cycle + 1);

    foreach (group[k]) begin
      group[k].head_expired = 1;
    end
    expect_count[COUNT_EXPIRED_TRIGGERS] = group.size();

    // both ranges gone while the marker still waits
    wait_crossing(t.tag + EXPIRY_AGE + 10);
    if ((u_dut.g_quadrant[0].u_engine.control_r.state != fv_matcher_pkg::ENGINE_MARKER)
        || (int'(engine_pointer[0]) != t.slot % (2 * TRIGGER_DEPTH))) begin
      fail("quadrant 0 is not waiting to write the marker of the last trigger");
    end
    for (int r = 0; r < LOSS_RANGES; r++) begin
      if (drop_live[0][r] || u_dut.late_ranges[0][r].valid) begin
        fail($sformatf("q0 loss range %0d still live at age %0d", r, age_of(TAG_W'(t.tag))));
      end
    end
    sink_stall[0] = 1'b0;
    end_test();
  endtask

  // Two flipped bits in the stored entry of a trigger, which every reader then reports. The
  // default pair hits the BCID and the tag.
  task automatic double_upset(input trigger_record t, input int first_bit = 40,
                              input int second_bit = 30);
    int slot;
    slot = t.slot % TRIGGER_DEPTH;
    u_dut.u_fifo.u_entries.memory[slot][TRIGGER_CODE_W+first_bit] ^= 1'b1;
    u_dut.u_fifo.u_entries.memory[slot][TRIGGER_CODE_W+second_bit] ^= 1'b1;
    t.head_entry_error = 1'b1;
    for (int q = 0; q < Q; q++) begin
      t.mode[q]   = HITS_NONE;
      t.status[q] = 6'b100000;
    end
  endtask

  // The builder pointer is moved to 20 first, so that a deep entry lies in a slot the sweep only
  // treats as occupied when it counts from the builder. The entry is repaired after its first
  // upset, so the second upset is again a single error and the frame comes out clean.
  task automatic test_sweep_repair_deep_entry();
    localparam int PASSED_TRIGGERS = 20;
    localparam int PENDING_TRIGGERS = 30;
    localparam int TARGET_OFFSET = 20;
    trigger_record t;
    int slot;
    logic [TRIGGER_WORD_W-1:0] original;
    begin_test("sweep repairs an entry deep behind a moved builder pointer");
    wait_crossing(40);
    for (int k = 0; k < PASSED_TRIGGERS; k++) begin
      send_trigger(20);
    end
    wait_idle(4000);

    // pending entries behind a held head
    head_stall = 1'b1;
    for (int k = 0; k < PENDING_TRIGGERS; k++) begin
      send_trigger(20);
      if (k == TARGET_OFFSET) begin
        t = last_trigger();
      end
    end
    wait_crossing(now_crossing() + 20);
    if ((entries.size() != PENDING_TRIGGERS) || (t.slot - entries[0].slot != TARGET_OFFSET)) begin
      fail($sformatf(
           "%0d entries pending, target at offset %0d", entries.size(), t.slot - entries[0].slot));
    end

    // first upset, repaired by the sweep
    slot = t.slot % TRIGGER_DEPTH;
    original = u_dut.u_fifo.u_entries.memory[slot];
    u_dut.u_fifo.u_entries.memory[slot][TRIGGER_CODE_W+40] ^= 1'b1;
    wait_cycles(2 * TRIGGER_DEPTH + 2);
    if (u_dut.u_fifo.u_entries.memory[slot] != original) begin
      fail("sweep did not repair the entry");
    end

    // second upset in another field of the same entry
    u_dut.u_fifo.u_entries.memory[slot][TRIGGER_CODE_W+30] ^= 1'b1;
    wait_cycles(2 * TRIGGER_DEPTH + 2);
    head_stall = 1'b0;
    expect_count[COUNT_ENTRY_CORRECTED] = 2;
    end_test();
  endtask

  task automatic test_tmr_upsets();
    begin_test("upsets in triplicated state");
    set_window(3, 3);
    wait_crossing(40);
    for (int k = 0; k < 4; k++) begin
      send_trigger(20);
    end
    @(negedge clk);
    u_dut.g_quadrant[2].u_engine.u_control.copy_r[1][2] ^= 1'b1;
    wait_cycles(7);
    u_dut.u_fifo.u_pointers.copy_r[0][3] ^= 1'b1;
    wait_cycles(9);
    u_dut.g_quadrant[1].u_engine.u_credits.copy_r[2][0] ^= 1'b1;
    wait_cycles(5);
    u_dut.g_quadrant[3].u_late_table.u_table.copy_r[0][4] ^= 1'b1;
    expect_count[COUNT_TMR_MATCHER] = 4;
    for (int k = 0; k < 4; k++) begin
      send_trigger(20);
    end
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset in traffic and a trigger in the first cycle after it");
    // the trigger after reset enters the FIFO in its acceptance cycle
    accept_lead = 0;
    wait_crossing(40);
    for (int k = 0; k < 6; k++) begin
      send_trigger(20);
    end
    wait_cycles(7);
    // one copy's reset alone is outvoted
    copy_reset = 3'b010;
    wait_cycles(3);
    copy_reset = '0;
    count_checked[COUNT_TMR_MATCHER] = 1'b0;
    wait_cycles(5);
    // full reset with triggers pending and one arriving during reset
    hold_reset = 1'b1;
    send_request = 1'b1;
    send_age = 20;
    send_type = int'(TRIGGER_EXTERNAL);
    wait_cycles(3);
    send_request = 1'b0;
    for (int k = 0; k < COUNTERS; k++) begin
      counted[k] = 0;
      expect_count[k] = 0;
    end
    send_request = 1'b1;
    hold_reset   = 1'b0;
    wait_cycles(2);
    // its window lies before the reset, so it is expired
    if (triggers.size() != 1 || triggers[0].accept_cycle != 0) begin
      fail("trigger not taken in the first cycle after reset");
    end else begin
      for (int q = 0; q < Q; q++) begin
        triggers[0].mode[q] = HITS_NONE;
        triggers[0].status[q][2] = 1'b1;
      end
      expect_count[COUNT_EXPIRED_TRIGGERS] = 1;
    end
    wait_crossing(50);
    send_trigger(20);
    wait_crossing(70);
    count_checked[COUNT_TMR_MATCHER] = 1'b1;
    end_test();
  endtask

  // Triggers that reach the expiry age while their search is under way.
  task automatic test_expire_during_search();
    trigger_record t;
    begin_test("expiry during a search");
    set_window(7, 7);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 150;
      retire_override_to[q] = 0;
      retire_override[q] = 1'b1;
    end
    wait_crossing(EXPIRY_AGE + 40);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 0;
    end

    // An engine gives up once its hold (T less seven crossings plus D) reaches the expiry age.
    // This trigger expires between the lookups and the compare.
    send_trigger(EXPIRY_AGE - 7 + D - 1);
    t = last_trigger();
    t.head_expired = -1;
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_NONE;
      t.status_mask[q] = 6'b000100;
      t.status[q][2] = 1'b1;
    end
    wait_idle(4000);

    // expires while reads wait on a slow ring
    ready_chance = 2;
    send_trigger(EXPIRY_AGE - 7 + D - 5);
    t = last_trigger();
    t.head_expired = -1;
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_PREFIX;
      t.status_mask[q] = 6'b000100;
      t.status[q][2] = 1'b1;
    end
    wait_idle(8000);
    ready_chance = 85;
    expect_count[COUNT_EXPIRED_TRIGGERS] = 2;
    count_checked[COUNT_HIT_CORRECTED] = 1'b0;
    count_checked[COUNT_HIT_UNCORRECTABLE] = 1'b0;
    end_test();
  endtask

  // The trigger ahead of an overflow record keeps one engine busy while the builder frames
  // everything before it. Once that engine writes its marker the head consumer pops the trigger
  // and the record as fast as it can, and new triggers refill the FIFO. The record's slot must not
  // be written again before the busy engine has skipped the record, or the engine would search the
  // new entry in the record's turn. The third way holds the engine on the record well past the
  // record's pop, as an added pipeline stage would. Returns the cycles from the engine passing the
  // record to the builder popping it, which is negative when the engine is the later one.
  typedef enum int {
    SLOW_POPS,
    HELD_READS,
    HELD_AT_RECORD
  } slowdown_e;

  task automatic record_behind_busy_engine(input slowdown_e slowdown, output int margin);
    localparam int BUSY = 1;
    localparam int HOLD_CYCLES = 40;
    trigger_record ahead;
    int record_index;
    int reuse_index;
    bit at_record;
    bit held;
    int skip_cycle;
    int pop_cycle;
    int reuse_cycle;

    margin = 0;

    // fill the FIFO with narrow triggers, the last one wide and full of hits in one quadrant
    for (int q = 0; q < Q; q++) begin
      pop_chance[q] = 100;
    end
    head_stall = 1'b1;
    set_window(1, 1);
    for (int k = 0; k < TRIGGER_DEPTH - 1; k++) begin
      if (k == 5) begin
        hit_chance[BUSY] = 900;
      end
      send_trigger(20);
    end
    set_window(7, 7);
    send_trigger(20);
    ahead = last_trigger();
    hit_chance[BUSY] = 100;
    set_window(1, 1);
    send_trigger(20);
    if (!record_valid) begin
      fail("no overflow record behind a full FIFO");
    end

    // slow the busy engine down in its search of the trigger ahead, by holding its ring reads
    // or by draining its event FIFO slowly
    while ((engine_pointer[BUSY] != POINTER_W'(ahead.slot))
           || (u_dut.g_quadrant[BUSY].u_engine.control_r.state != fv_matcher_pkg::ENGINE_READ))
    begin
      @(negedge clk);
    end
    if (slowdown == HELD_READS) begin
      ready_stall[BUSY] = 1'b1;
    end else begin
      pop_chance[BUSY] = 10;
    end
    head_stall  = 1'b0;
    head_chance = 100;
    while (record_valid) begin
      @(negedge clk);
    end
    record_index = record.slot;
    reuse_index  = record_index + TRIGGER_DEPTH;
    if (record_index != ahead.slot + 1) begin
      fail($sformatf("record placed at %0d, the trigger ahead at %0d", record_index, ahead.slot));
    end

    // refill every free place until an entry has taken the record's slot
    at_record = 1'b0;
    held = 1'b0;
    skip_cycle = -1;
    pop_cycle = -1;
    reuse_cycle = -1;
    for (int waited = 0; (reuse_cycle < 0) && (waited < 20000); waited++) begin
      @(negedge clk);
      if ((occupancy < TRIGGER_DEPTH) && !record_valid && !send_request
          && (accept_queue.size() == 0) && !trigger_valid) begin
        send_request = 1'b1;
        send_age = 20;
        send_type = int'(TRIGGER_EXTERNAL);
      end
      if ((slowdown == HELD_READS) && ready_stall[BUSY] && (occupancy == TRIGGER_DEPTH)
          && (entries[0].trigger == ahead)) begin
        ready_stall[BUSY] = 1'b0;
      end
      if ((slowdown != HELD_READS) && (engine_pointer[BUSY] != POINTER_W'(ahead.slot))) begin
        pop_chance[BUSY] = 100;
      end
      if (engine_pointer[BUSY] == POINTER_W'(record_index)) begin
        at_record = 1'b1;
      end else if (at_record && (skip_cycle < 0)) begin
        skip_cycle = cycle;
      end
      if ((slowdown == HELD_AT_RECORD) && at_record && !held) begin
        force u_dut.g_quadrant[1].u_engine.advance = 1'b0;
        held = 1'b1;
      end
      if (held && (skip_cycle < 0) && (pop_cycle >= 0) && record_valid
          && (cycle >= pop_cycle + HOLD_CYCLES)) begin
        release u_dut.g_quadrant[1].u_engine.advance;
      end
      if (head_pop && head.overflow && (int'(head.slot) == record_index % TRIGGER_DEPTH)) begin
        pop_cycle = cycle;
      end
      if (slot_next > reuse_index) begin
        reuse_cycle = cycle;
      end
    end
    if (held) begin
      release u_dut.g_quadrant[1].u_engine.advance;
    end

    if (reuse_cycle < 0) begin
      fail("no entry took the record's slot");
    end else if ((skip_cycle < 0) || (reuse_cycle <= skip_cycle)) begin
      fail("the record's slot was written again before the busy engine skipped it");
    end
    if (pop_cycle < 0) begin
      fail("the record never left the head");
    end
    margin = pop_cycle - skip_cycle;
    if ((slowdown == HELD_AT_RECORD) && (margin >= 0)) begin
      fail("the busy engine was not held on the record past its pop");
    end
    wait_idle(20000);
  endtask

  task automatic test_record_behind_busy_engine();
    int slow_pop_margin;
    int held_read_margin;
    int held_engine_margin;
    begin_test("overflow record framed while an engine is busy");
    wait_crossing(40);
    record_behind_busy_engine(SLOW_POPS, slow_pop_margin);
    record_behind_busy_engine(HELD_READS, held_read_margin);
    record_behind_busy_engine(HELD_AT_RECORD, held_engine_margin);
    $display("record popped %0d cycles after the skip with slow event FIFO pops", slow_pop_margin);
    $display("record popped %0d cycles after the skip with held ring reads", held_read_margin);
    $display("record popped %0d cycles after the skip with the engine held on it",
             held_engine_margin);
    end_test();
  endtask

  // Every hit of a stretch of crossings turns late, and the stretch is retired under LATENCY 20.
  // LATENCY is then raised, so that a trigger's window lies in the stretch. No quadrant stored a
  // hit of the window, and each must still report it expired. Its late ranges may have left with
  // the retirement, so the late flag is not compared.
  task automatic test_lost_window_retired();
    trigger_record t;
    int lost_from;
    begin_test("retired window whose hits were all late");
    set_window(3, 3);
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 500;
    end
    wait_crossing(40);
    lost_from   = now_crossing();
    late_chance = 1000;
    wait_crossing(lost_from + 40);
    late_chance = 0;
    wait_crossing(lost_from + 100);
    config_bundle.latency = LATENCY_W'(120);
    wait_crossing(lost_from + 138);
    send_trigger(120);
    t = last_trigger();
    if ((t.tag - t.window_before < lost_from) || (t.tag + t.window_after > lost_from + 30)) begin
      fail($sformatf("window of T %0d outside the lost crossings from %0d", t.tag, lost_from));
    end
    for (int q = 0; q < Q; q++) begin
      t.mode[q] = HITS_NONE;
      t.status[q][2] = 1'b1;
      t.status_mask[q][1] = 1'b0;
    end
    expect_count[COUNT_EXPIRED_TRIGGERS] = 1;
    end_test();
  endtask

  // A trigger's command is sampled under LATENCY 120, and LATENCY falls to 16 one to ten cycles
  // after that strobe cycle. Retirement must keep the window until the search, so every hit
  // arrives and no flag is set.
  task automatic test_latency_drop_after_accept();
    int strobe_cycle;
    begin_test("LATENCY lowered just after an acceptance");
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 500;
    end
    config_bundle.latency = LATENCY_W'(120);
    wait_crossing(140);
    for (int offset = 1; offset <= 10; offset++) begin
      // accepted in the cycle after the strobe cycle, with the pulse in the matcher a cycle later
      @(negedge clk);
      while (cycle % 2 == 0) begin
        @(negedge clk);
      end
      strobe_cycle = cycle - 1;
      send_age = 120;
      send_type = int'(TRIGGER_EXTERNAL);
      send_request = 1'b1;
      while (cycle < strobe_cycle + offset) begin
        @(negedge clk);
      end
      config_bundle.latency = LATENCY_W'(16);
      wait_idle(4000);
      config_bundle.latency = LATENCY_W'(120);
      wait_crossing(now_crossing() + 130);
    end
    if (hits_checked == 0) begin
      fail("the triggers found no hits");
    end
    end_test();
  endtask

  // Windows that start at the first crossing after reset or before it. The time base counts the
  // first crossing after reset, crossing 0 here, as 1, so a window from crossing -1 here on
  // reaches back before the reset. A window whose first index entry is written is searched.
  task automatic test_windows_at_reset();
    trigger_record t;
    begin_test("windows starting at the last reset");
    wait_crossing(12);
    send_at_tag = 1'b1;
    for (int first = -4; first <= 0; first++) begin
      send_tag = first + 1;
      send_trigger(0);
      t = last_trigger();
      for (int q = 0; q < Q; q++) begin
        t.status[q][2] = first < 0;
        if (first + D < 0) begin
          t.mode[q] = HITS_NONE;
        end
      end
    end
    send_at_tag = 1'b0;
    expect_count[COUNT_EXPIRED_TRIGGERS] = 4;
    wait_idle(2000);
    if (hits_checked == 0) begin
      fail("the windows after reset found no hits");
    end
    end_test();
  endtask

  // A trigger whose T is older than that of the trigger ahead of it, as after a LATENCY increase,
  // waits while quadrant 0 reads the one ahead from a stalled ring. Quadrant 0's hold then lies
  // after the waiting trigger's first crossings, and retirement must still keep them until its
  // search.
  task automatic test_older_trigger_behind_busy_engine();
    trigger_record ahead;
    trigger_record behind;
    int first_write;
    begin_test("older trigger behind a busy engine");
    set_window(7, 7);
    wait_crossing(60);
    ready_stall[0] = 1'b1;
    send_trigger(20);
    ahead = last_trigger();
    set_window(1, 1);
    wait_crossing(now_crossing() + 6);
    send_at_tag = 1'b1;
    send_tag = ahead.tag - 10;
    send_trigger(0);
    send_at_tag = 1'b0;
    behind = last_trigger();
    first_write = behind.tag - behind.window_before + D;
    if (behind.tag >= ahead.tag) begin
      fail($sformatf("T %0d is not older than the %0d ahead", behind.tag, ahead.tag));
    end
    wait_crossing(now_crossing() + 60);
    if ((engine_pointer[0] != POINTER_W'(ahead.slot)) || (age_of(
            hold_tag[0]
        ) >= age_of(
            TAG_W'(first_write)
        ))) begin
      fail("quadrant 0 is not held on the trigger ahead with a hold after the window behind");
    end
    ready_stall[0] = 1'b0;
    end_test();
  endtask

  // The same pair behind a filler trigger, with quadrant 0's event FIFO stalled until every
  // trigger has expired, so that quadrant 0 runs out of credits in the trigger ahead. A third
  // trigger, older again, waits in the open generation while the older one's generation is
  // closed. The guard follows the expiry age meanwhile, and leaves once quadrant 0 has passed
  // both.
  task automatic test_guard_past_expiry();
    trigger_record group[$];
    trigger_record ahead;
    trigger_record behind;
    trigger_record last;
    int guard_peak;
    bit guard_dropped;
    begin_test("guard of an older trigger past the expiry age");
    set_window(7, 7);
    hit_chance[0] = 500;
    wait_crossing(60);
    sink_stall[0] = 1'b1;
    send_trigger(20);
    group.push_back(last_trigger());
    wait_crossing(now_crossing() + 16);
    send_trigger(20);
    ahead = last_trigger();
    set_window(1, 1);
    wait_crossing(now_crossing() + 6);
    send_at_tag = 1'b1;
    send_tag = ahead.tag - 10;
    send_trigger(0);
    send_at_tag = 1'b0;
    behind = last_trigger();
    wait_crossing(now_crossing() + 2);
    send_at_tag = 1'b1;
    send_tag = ahead.tag - 12;
    send_trigger(0);
    send_at_tag = 1'b0;
    last = last_trigger();
    group.push_back(ahead);
    group.push_back(behind);
    group.push_back(last);
    // the guard holds every ring, so the hit rate is lowered for the wait
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 100;
    end
    ahead.mode[0]  = HITS_PREFIX;
    behind.mode[0] = HITS_NONE;
    last.mode[0]   = HITS_NONE;
    foreach (group[k]) begin
      group[k].head_expired = 1;
      if (group[k] != group[0]) begin
        group[k].status_mask[0] = 6'b000100;
        group[k].status[0][2]   = 1'b1;
      end
    end
    expect_count[COUNT_EXPIRED_TRIGGERS] = group.size();

    guard_peak = 0;
    guard_dropped = 1'b0;
    while (now_crossing() < last.tag + EXPIRY_AGE + 20) begin
      @(negedge clk);
      if (!guard_valid) begin
        guard_dropped = 1'b1;
      end else if (age_of(guard_tag) > guard_peak) begin
        guard_peak = age_of(guard_tag);
      end
    end
    if (guard_dropped) begin
      fail("the guard left while quadrant 0 was still short of the older triggers");
    end
    // the guard steps to 961 with the crossing and is pulled back to 960 in the next cycle
    if ((guard_peak < EXPIRY_AGE) || (guard_peak > EXPIRY_AGE + 1)) begin
      fail($sformatf("the guard reached age %0d", guard_peak));
    end
    sink_stall[0] = 1'b0;
    wait_idle(4000);
    if (guard_valid) begin
      fail("the guard stayed after quadrant 0 passed the older triggers");
    end
    count_checked[COUNT_HIT_CORRECTED] = 1'b0;
    count_checked[COUNT_HIT_UNCORRECTABLE] = 1'b0;
    end_test();
  endtask

  // Poisson triggers and hits with random backpressure, checked event by event.
  task automatic test_random(input int seed, input int crossings, input int trigger_chance,
                             input bit self_trigger);
    int latency;
    int bound;
    begin_test($sformatf("random seed %0d", seed), seed);
    latency = self_trigger ? 2 : 16 + ($urandom % 40);
    bound = $urandom % 8;
    config_bundle.latency = LATENCY_W'(self_trigger ? 16 : latency);
    set_late_bound(bound);
    delay_max = bound;
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 200 + ($urandom % 200);
      pop_chance[q] = 30 + ($urandom % 70);
    end
    late_chance = 4;
    upset_chance = 6;
    head_chance = 20 + ($urandom % 80);
    ready_chance = 60 + ($urandom % 40);
    grant_chance = 50 + ($urandom % 50);
    lookup_delay_max = 1 + ($urandom % 3);
    ring_low_random = 1'b1;
    drop_model = 1'b1;
    wait_crossing(80);
    while (now_crossing() < crossings) begin
      @(negedge clk);
      if ((cycle % 2 == 1) && (($urandom % 1000) < trigger_chance) && !send_request) begin
        set_window($urandom % 8, $urandom % 8);
        send_request = 1'b1;
        send_age = latency;
        send_type = self_trigger ? int'(TRIGGER_SELF) : int'(TRIGGER_EXTERNAL);
      end
    end
    for (int q = 0; q < Q; q++) begin
      hit_chance[q] = 0;
    end
    end_test(100000);
  endtask

  // MAIN
  int only;
  int stress;

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    hold_reset = 1'b1;
    copy_reset = '0;
    send_request = 1'b0;
    send_ec0 = 1'b0;
    bcid_seed = 11;
    default_knobs();
    rst_n = 1'b0;
    rst_tmr_n = '0;
    // The run flag has no reset. Its copies start low, as after a reset pin held low before the
    // first edge, so the array write enables are known from that edge on.
    u_dut.u_run_flag.run_r = '0;
    timebase = '0;
    trigger_valid = 1'b0;
    trigger = '0;
    accepted = 1'b0;
    accepted_tag = '0;
    ec0 = 1'b0;
    lookup_done = '0;
    lookup_response = '0;
    write_pointer = '0;
    retire_pointer = '0;
    retire_crossing = '0;
    read_ready = '0;
    read_data_valid = '0;
    read_data = '0;
    late_valid = '0;
    late_tag = '0;
    ring_low = '0;
    event_pop = '0;
    head_pop = 1'b0;
    void'($urandom(1));

    if (!$value$plusargs("only=%d", only)) begin
      only = -1;
    end
    test_count = 0;
    if ((only < 0) || (only == 0)) test_one_trigger();
    test_count = 1;
    if ((only < 0) || (only == 1)) test_overlapping_windows();
    test_count = 2;
    if ((only < 0) || (only == 2)) test_tag_wrap();
    test_count = 3;
    if ((only < 0) || (only == 3)) test_empty_window();
    test_count = 4;
    if ((only < 0) || (only == 4)) test_empty_retired();
    test_count = 5;
    if ((only < 0) || (only == 5)) test_start_retired();
    test_count = 6;
    if ((only < 0) || (only == 6)) test_end_retired();
    test_count = 7;
    if ((only < 0) || (only == 7)) test_hit_upsets();
    test_count = 8;
    if ((only < 0) || (only == 8)) test_index_errors();
    test_count = 9;
    if ((only < 0) || (only == 9)) test_overflow_record();
    test_count = 10;
    if ((only < 0) || (only == 10)) test_record_ec0();
    test_count = 11;
    if ((only < 0) || (only == 11)) test_busy();
    test_count = 12;
    if ((only < 0) || (only == 12)) test_expiry();
    test_count = 13;
    if ((only < 0) || (only == 13)) test_late_table();
    test_count = 14;
    if ((only < 0) || (only == 14)) test_drop_ranges();
    test_count = 15;
    if ((only < 0) || (only == 15)) test_credit_exhaustion();
    test_count = 16;
    if ((only < 0) || (only == 16)) test_entry_upsets();
    test_count = 17;
    if ((only < 0) || (only == 17)) test_tmr_upsets();
    test_count = 18;
    if ((only < 0) || (only == 18)) test_reset_in_traffic();
    test_count = 23;
    if ((only < 0) || (only == 23)) test_expire_during_search();
    test_count = 24;
    if ((only < 0) || (only == 24)) test_record_behind_busy_engine();
    test_count = 25;
    if ((only < 0) || (only == 25)) test_uncorrectable_closes_at_once();
    test_count = 26;
    if ((only < 0) || (only == 26)) test_loss_flags_kept_past_expiry();
    test_count = 27;
    if ((only < 0) || (only == 27)) test_sweep_repair_deep_entry();
    test_count = 28;
    if ((only < 0) || (only == 28)) test_lost_window_retired();
    test_count = 29;
    if ((only < 0) || (only == 29)) test_latency_drop_after_accept();
    test_count = 30;
    if ((only < 0) || (only == 30)) test_windows_at_reset();
    test_count = 31;
    if ((only < 0) || (only == 31)) test_older_trigger_behind_busy_engine();
    test_count = 32;
    if ((only < 0) || (only == 32)) test_guard_past_expiry();
    test_count = 19;
    if ((only < 0) || (only == 19)) test_random(101, 4000, 25, 1'b0);
    test_count = 20;
    if ((only < 0) || (only == 20)) test_random(202, 4000, 60, 1'b0);
    test_count = 21;
    if ((only < 0) || (only == 21)) test_random(303, 4000, 25, 1'b1);
    test_count = 22;
    if ((only < 0) || (only == 22)) test_random(404, 6000, 120, 1'b0);

    if ($value$plusargs("stress=%d", stress)) begin
      for (int k = 0; k < stress; k++) begin
        test_count = 100 + k;
        test_random(5000 + k, 3000 + 500 * (k % 4), 10 + 20 * (k % 7), k % 5 == 4);
      end
    end

    $finish;
  end

  // The summary comes last. A failing run exits nonzero without the coverage dump.
  final begin
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) exit(1);
  end

  // WATCHDOG
  initial begin
    #(10 * 2_000_000);
    $display("watchdog: simulation ran past its cycle limit in %s", test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    exit(1);
  end

endmodule
