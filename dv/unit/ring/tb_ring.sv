module tb_ring;
  import fv_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int D = READOUT_DELAY;
  localparam int SERVE_LIMIT = 4;  // crossings a retire request may wait for the slot
  localparam int TESTS = 14;
  localparam int RETENTION_MAX = LATENCY_MAX + 2 * ((1 << WINDOW_W) - 1)
      + ((1 << LATE_BOUND_W) - 1) + D + 2;
  localparam int YOUNGER_SPAN = 16;  // crossings read from the hold of a younger trigger on

  // Mirror of the drop table's triplicated word, for upset injection
  typedef struct packed {
    loss_range_t [LOSS_RANGES-1:0]  range;
    logic [LOSS_RANGES-1:0]         leave;
    logic [LOSS_RANGES-1:0]         clip;
    logic [TAG_W-1:0]               clip_limit;
    logic [$clog2(LOSS_RANGES)-1:0] newest;
    logic [TAG_W-1:0]               limit;
  } drop_table_t;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                              rst_n;
  logic            [ TMR_COPIES-1:0] rst_tmr_n;
  logic            [ TMR_COPIES-1:0] release_tmr_n;
  timebase_t                         timebase;
  config_t                           config_bundle;
  logic            [  LATENCY_W-1:0] latency;
  logic                              write_valid;
  hit_codeword_t                     write_codeword;
  logic            [ RING_PTR_W-1:0] write_pointer;
  logic            [ RING_PTR_W-1:0] retire_pointer;
  logic            [      TAG_W-1:0] retire_crossing;
  logic                              retire_request;
  logic            [      TAG_W-1:0] retire_tag;
  logic                              retire_done;
  index_response_t                   retire_response;
  logic                              hold_valid;
  logic            [      TAG_W-1:0] hold_tag;
  logic                              guard_valid;
  logic            [      TAG_W-1:0] guard_tag;
  logic                              read_valid;
  logic            [RING_ADDR_W-1:0] read_address;
  logic                              read_ready;
  logic                              read_data_valid;
  hit_codeword_t                     read_data;
  loss_range_t     [LOSS_RANGES-1:0] drop_ranges;
  logic                              ring_low;
  count_steps_t                      count_steps;

  fv_ring_manager #(
      .QUADRANT(2)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (config_bundle),
      .i_latency        (latency),
      .i_write_valid    (write_valid),
      .i_write_codeword (write_codeword),
      .o_write_pointer  (write_pointer),
      .o_retire_pointer (retire_pointer),
      .o_retire_crossing(retire_crossing),
      .o_retire_request (retire_request),
      .o_retire_tag     (retire_tag),
      .i_retire_done    (retire_done),
      .i_retire_response(retire_response),
      .i_hold_valid     (hold_valid),
      .i_hold_tag       (hold_tag),
      .i_guard_valid    (guard_valid),
      .i_guard_tag      (guard_tag),
      .i_read_valid     (read_valid),
      .i_read_address   (read_address),
      .o_read_ready     (read_ready),
      .o_read_data_valid(read_data_valid),
      .o_read_data      (read_data),
      .o_drop_ranges    (drop_ranges),
      .o_ring_low       (ring_low),
      .o_count_steps    (count_steps)
  );

  // HELPERS
  function automatic logic [TAG_W-1:0] age(input logic [TAG_W-1:0] now,
                                           input logic [TAG_W-1:0] tag);
    return now - tag;
  endfunction

  function automatic int distance(input logic [RING_PTR_W-1:0] from,
                                  input logic [RING_PTR_W-1:0] to);
    return int'(RING_PTR_W'(to - from));
  endfunction

  function automatic int retention();
    return int'(config_bundle.latency) + int'(config_bundle.window_before)
        + int'(config_bundle.window_after) + int'(config_bundle.search_late_bound) + D + 2;
  endfunction

  // STIMULUS KNOBS
  int write_rate;  // percent of cycles with a write outside bursts
  int burst_rate;  // per mille of cycles that start a burst
  int burst_length;
  int tag_spread;  // crossings a hit may lag behind its earliest write crossing
  int read_mode;  // 0 none, 1 live entries, 2 same bank as the write, 3 held crossing,
                  // 4 crossings of younger pending triggers
  int read_rate;
  int serve_rate;  // percent of phase-1 slots that serve a waiting retire request
  int error_rate;  // percent of retire responses made uncorrectable
  bit unknown_response;  // the index response shows X wherever the RAM word is undefined
  int upset_rate;  // per mille of cycles with one flipped register copy
  bit table_upsets;  // flips go to the drop table only, live ranges first

  // Inputs set by the tests take effect at the next falling edge
  config_t settings;
  logic rst_n_next;
  logic hold_valid_next;
  logic [TAG_W-1:0] hold_tag_next;
  logic guard_valid_next;
  logic [TAG_W-1:0] guard_tag_next;

  // The run flag takes the reset chains one stage early, so it sees the next reset value before
  // the rising edge at which that value is applied.
  assign release_tmr_n = {TMR_COPIES{rst_n_next}};

  // TIME BASE AND COLLECTOR INDEX
  logic [TAG_W-1:0] tag;
  logic phase0;
  int crossings;
  logic [RING_PTR_W-1:0] index_pointer[TAG_MODULUS];
  bit index_written[TAG_MODULUS];
  int serve_wait;
  int burst_left;

  // ENGINE
  bit engine_pending;
  logic [RING_ADDR_W-1:0] engine_address;
  bit engine_refused;
  int held_cursor;
  logic [TAG_W-1:0] engine_crossing;
  logic [TAG_W-1:0] younger_holds[$];

  // MODEL STATE
  logic [RING_PTR_W-1:0] m_write;
  logic [RING_PTR_W-1:0] m_retire;
  bit m_started;
  logic [TAG_W-1:0] m_crossing;
  bit m_request;
  logic [TAG_W-1:0] m_request_tag;
  int m_retention;  // retention register, from the sampled LATENCY of the cycle before
  bit m_response_valid;
  bit m_response_usable;
  logic [RING_PTR_W-1:0] m_response_pointer;
  logic [TAG_W-1:0] m_response_tag;
  bit m_read_stage1;
  bit m_read_stage2;
  logic [RING_ADDR_W-1:0] m_read_address1;
  bit m_read_known1;
  bit m_read_known2;
  hit_codeword_t m_read_data2;
  bit m_drop_valid;
  logic [TAG_W-1:0] m_drop_tag;
  logic [TAG_W-1:0] m_last_tag;  // the table counts ages from the tag of the last cycle
  logic [TAG_W-1:0] m_limit;  // limit taken in the last cycle, compared in this one
  logic [TAG_W-1:0] m_clip_limit;  // limit compared in the last cycle, applied in this one
  bit m_leave[LOSS_RANGES];
  bit m_clip[LOSS_RANGES];
  loss_range_t m_table[LOSS_RANGES];
  logic [$clog2(LOSS_RANGES)-1:0] m_newest;
  loss_range_t [LOSS_RANGES-1:0] last_ranges;  // ranges shown in the last cycle
  bit last_ranges_known;
  bit m_low;
  bit m_upset;
  bit m_upset_step;
  hit_codeword_t m_memory[RING_DEPTH];
  bit m_memory_known[RING_DEPTH];
  logic [TAG_W-1:0] m_memory_crossing[RING_DEPTH];

  // Dropped tags still inside the leaving limit, with the cycle they must be covered from
  logic [TAG_W-1:0] pending_drop_tag[$];
  longint pending_drop_cycle[$];

  // RESULTS
  longint cycle;
  int errors;
  int test_errors;
  int passed;
  int failed;
  int refused_reads;
  int accepted_reads;
  int drops;
  int widenings;
  int openings;
  int clips;
  int leavings;
  int moves;
  int unwritten_responses;
  int error_responses;
  int upsets;
  int live_range_flips;
  int coverage_checks;
  int leaving_checks;
  int tags_given_up;

  // CHECKS
  task automatic mismatch(input string what, input string got, input string expected);
    errors++;
    test_errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s is %s, expected %s", cycle, what, got, expected);
    end
  endtask

  `define CHECK_EQUAL(WHAT, GOT, EXPECTED) \
    if ((GOT) !== (EXPECTED)) mismatch(WHAT, $sformatf("%0h", GOT), $sformatf("%0h", EXPECTED));

  function automatic bit write_accepted();
    return rst_n && write_valid && (distance(m_retire, m_write) < RING_DEPTH);
  endfunction

  function automatic logic [TAG_W-1:0] expected_crossing();
    return m_started ? m_crossing : tag + TAG_W'(D + 1);
  endfunction

  task automatic check_outputs();
    bit expected_ready;
    logic [TAG_W-1:0] crossing;
    count_steps_t expected_steps;

    expected_ready = rst_n && !(write_accepted() && (m_write[0] == read_address[0]));
    crossing = expected_crossing();
    expected_steps = '0;
    expected_steps[COUNT_DROPPED_HITS] = COUNT_STEP_W'(m_drop_valid);
    expected_steps[COUNT_TMR_RING] = COUNT_STEP_W'(m_upset_step);

    `CHECK_EQUAL("write pointer", write_pointer, m_write)
    `CHECK_EQUAL("retire pointer", retire_pointer, m_retire)
    `CHECK_EQUAL("retire crossing", retire_crossing, crossing)
    `CHECK_EQUAL("retire request", retire_request, m_request)
    if (m_request) `CHECK_EQUAL("retire tag", retire_tag, m_request_tag)
    if (read_valid) `CHECK_EQUAL("read ready", read_ready, expected_ready)
    `CHECK_EQUAL("read data valid", read_data_valid, m_read_stage2)
    if (m_read_stage2 && m_read_known2) `CHECK_EQUAL("read data", read_data, m_read_data2)
    `CHECK_EQUAL("ring low", ring_low, m_low)
    `CHECK_EQUAL("count steps", count_steps, expected_steps)
    for (int i = 0; i < LOSS_RANGES; i++) begin
      `CHECK_EQUAL($sformatf("drop range %0d valid", i), drop_ranges[i].valid, m_table[i].valid)
      if (m_table[i].valid) `CHECK_EQUAL($sformatf("drop range %0d", i), drop_ranges[i], m_table[i])
    end
  endtask

  // Every dropped tag not yet older than the leaving limit lies in some range.
  task automatic check_coverage();
    logic [TAG_W-1:0] limit_age;
    int i;

    limit_age = age(tag, expected_crossing() - TAG_W'(D));
    i = 0;
    while (i < pending_drop_tag.size()) begin
      logic [TAG_W-1:0] drop_age;
      bit covered;

      drop_age = age(tag, pending_drop_tag[i]);
      if (drop_age > limit_age) begin
        pending_drop_tag.delete(i);
        pending_drop_cycle.delete(i);
        continue;
      end
      if (pending_drop_cycle[i] <= cycle) begin
        covered = 1'b0;
        for (int e = 0; e < LOSS_RANGES; e++) begin
          logic [TAG_W-1:0] first_age;
          logic [TAG_W-1:0] last_age;

          first_age = age(tag, drop_ranges[e].first);
          last_age  = age(tag, drop_ranges[e].last);
          if (drop_ranges[e].valid && (first_age >= drop_age) && (drop_age >= last_age)) begin
            covered = 1'b1;
          end
        end
        coverage_checks++;
        if (!covered)
          mismatch("dropped tag coverage", $sformatf("%0h", pending_drop_tag[i]), "covered");
      end
      i++;
    end
  endtask

  // A tag that some range covered in the last cycle may be given up only once it is older than
  // the retire crossing less D. This holds for any timing of the table's pipeline.
  task automatic check_leaving();
    logic [TAG_W-1:0] limit_age;

    if (!rst_n || !last_ranges_known) return;
    if (drop_ranges == last_ranges) return;
    limit_age = age(tag, expected_crossing() - TAG_W'(D));
    for (int e = 0; e < LOSS_RANGES; e++) begin
      logic [TAG_W-1:0] first_age;
      logic [TAG_W-1:0] last_age;

      if (!last_ranges[e].valid) continue;
      first_age = age(tag, last_ranges[e].first);
      last_age  = age(tag, last_ranges[e].last);
      for (int tag_age = int'(last_age); tag_age <= int'(first_age); tag_age++) begin
        bit covered;

        leaving_checks++;
        covered = 1'b0;
        for (int now = 0; now < LOSS_RANGES; now++) begin
          if (drop_ranges[now].valid && (age(tag, drop_ranges[now].first) >= TAG_W'(tag_age))
              && (TAG_W'(tag_age) >= age(tag, drop_ranges[now].last))) begin
            covered = 1'b1;
          end
        end
        if (!covered && (tag_age <= int'(limit_age))) begin
          mismatch("range left early", $sformatf("tag %0h given up at age %0d", tag - TAG_W'(
                   tag_age), tag_age), $sformatf("kept up to age %0d", limit_age));
        end
        if (!covered) tags_given_up++;
      end
    end
  endtask

  task automatic remember_ranges();
    last_ranges = drop_ranges;
    last_ranges_known = rst_n;
  endtask

  // MODEL OF THE DROP TABLE
  // The leaving limit is taken in one cycle and compared with the ranges in the next. The range
  // then leaves, or has its first tag clipped to that limit, in the cycle after the compare,
  // unless a drop has changed it in between. Ages count from the tag of the cycle before.
  task automatic model_table(input logic [TAG_W-1:0] limit);
    logic [TAG_W-1:0] limit_age;
    logic [TAG_W-1:0] drop_age;
    logic [TAG_W-1:0] newest_first_age;
    logic [TAG_W-1:0] newest_last_age;
    bit leave_next[LOSS_RANGES];
    bit clip_next[LOSS_RANGES];
    bit covered;
    int written;
    int free;

    // apply the compares of the last cycle
    for (int i = 0; i < LOSS_RANGES; i++) begin
      if (m_table[i].valid && m_leave[i]) begin
        m_table[i].valid = 1'b0;
        leavings++;
      end else if (m_table[i].valid && m_clip[i]) begin
        if (m_table[i].first != m_clip_limit) clips++;
        m_table[i].first = m_clip_limit;
      end
    end

    // compare with the limit taken in the last cycle
    limit_age = age(m_last_tag, m_limit);
    for (int i = 0; i < LOSS_RANGES; i++) begin
      leave_next[i] = m_table[i].valid && (age(m_last_tag, m_table[i].last) > limit_age);
      clip_next[i]  = m_table[i].valid && (age(m_last_tag, m_table[i].first) > limit_age);
    end

    // enter the drop of the last cycle
    written = -1;
    if (m_drop_valid) begin
      drop_age = age(m_last_tag, m_drop_tag);
      covered  = 1'b0;
      free     = -1;
      for (int i = LOSS_RANGES - 1; i >= 0; i--) begin
        if (!m_table[i].valid) free = i;
        if (m_table[i].valid && (age(m_last_tag, m_table[i].first) >= drop_age)
            && (drop_age >= age(m_last_tag, m_table[i].last))) begin
          covered = 1'b1;
        end
      end
      newest_first_age = age(m_last_tag, m_table[m_newest].first);
      newest_last_age = age(m_last_tag, m_table[m_newest].last);
      if (covered || (drop_age > limit_age)) begin
        // nothing to enter
      end else if (m_table[m_newest].valid
                   && ((int'(drop_age) + 1 == int'(newest_last_age)) || (free < 0))) begin
        if (drop_age > newest_first_age) m_table[m_newest].first = m_drop_tag;
        if (drop_age < newest_last_age) m_table[m_newest].last = m_drop_tag;
        if (free < 0) widenings++;
        written = int'(m_newest);
      end else begin
        m_table[free].valid = 1'b1;
        m_table[free].first = m_drop_tag;
        m_table[free].last = m_drop_tag;
        m_newest = $clog2(LOSS_RANGES)'(free);
        openings++;
        written = free;
      end
    end

    for (int i = 0; i < LOSS_RANGES; i++) begin
      m_leave[i] = leave_next[i] && (i != written);
      m_clip[i]  = clip_next[i] && (i != written);
    end
    m_clip_limit = m_limit;
    m_limit = limit;
    m_last_tag = tag;
  endtask

  // The oldest of the retention horizon, the hold and the guard. A hold or guard older than the
  // expiry age stops retirement at that age.
  function automatic logic [TAG_W-1:0] model_target();
    logic [TAG_W-1:0] hold_age;
    logic [TAG_W-1:0] guard_age;
    logic [TAG_W-1:0] target;
    int oldest;

    hold_age  = age(tag, hold_tag);
    guard_age = age(tag, guard_tag);
    if ((hold_valid && (int'(hold_age) > EXPIRY_AGE))
        || (guard_valid && (int'(guard_age) > EXPIRY_AGE))) begin
      return tag - TAG_W'(EXPIRY_AGE);
    end
    oldest = m_retention;
    target = tag - TAG_W'(m_retention);
    if (hold_valid && (int'(hold_age) > oldest)) begin
      oldest = int'(hold_age);
      target = hold_tag;
    end
    if (guard_valid && (int'(guard_age) > oldest)) begin
      target = guard_tag;
    end
    return target;
  endfunction

  task automatic model_reset();
    m_write = '0;
    m_retire = '0;
    m_started = 1'b0;
    m_crossing = '0;
    m_request = 1'b0;
    m_request_tag = '0;
    m_retention = RETENTION_MAX;
    m_response_valid = 1'b0;
    m_response_usable = 1'b0;
    m_response_pointer = '0;
    m_response_tag = '0;
    m_read_stage1 = 1'b0;
    m_read_stage2 = 1'b0;
    m_read_known1 = 1'b0;
    m_read_known2 = 1'b0;
    m_drop_valid = 1'b0;
    m_drop_tag = '0;
    m_last_tag = tag;
    m_limit = '0;
    m_clip_limit = '0;
    foreach (m_leave[i]) m_leave[i] = 1'b0;
    foreach (m_clip[i]) m_clip[i] = 1'b0;
    foreach (m_table[i]) m_table[i] = '0;
    m_newest = 0;
    m_low = 1'b0;
    m_upset_step = 1'b0;
    pending_drop_tag.delete();
    pending_drop_cycle.delete();
  endtask

  // Advance the model by the cycle whose inputs are applied now.
  task automatic model_step();
    bit accept_write;
    bit drop;
    bit accept_read;
    logic [RING_PTR_W-1:0] write_next;
    int response_distance;
    int live_distance;

    m_upset_step = m_upset;
    m_upset = 1'b0;

    if (!rst_n) begin
      model_reset();
      return;
    end

    accept_write = write_accepted();
    drop = write_valid && !accept_write;
    accept_read = read_valid && read_ready;

    // read pipeline
    m_read_stage2 = m_read_stage1;
    m_read_known2 = m_read_known1;
    m_read_data2 = m_memory[m_read_address1];
    m_read_stage1 = accept_read;
    m_read_address1 = read_address;
    m_read_known1 = m_memory_known[read_address];
    if (accept_read) accepted_reads++;

    // drop table, then the new drop
    model_table(expected_crossing() - TAG_W'(D));
    m_drop_valid = drop;
    m_drop_tag = write_codeword.hit.tag;
    if (drop) begin
      drops++;
      pending_drop_tag.push_back(write_codeword.hit.tag);
      pending_drop_cycle.push_back(cycle + 2);
    end

    // status
    m_low = (RING_DEPTH - distance(m_retire, m_write)) < int'(config_bundle.ring_busy_free);

    // retirement, with the crossing moving forward only
    write_next = m_write + RING_PTR_W'(accept_write);
    response_distance = distance(m_response_pointer, m_write);
    live_distance = distance(m_retire, m_write);
    if (m_response_valid && m_response_usable && (response_distance <= live_distance)) begin
      if (m_retire != m_response_pointer) moves++;
      m_retire = m_response_pointer;
      if (!m_started || (age(tag, m_response_tag) < age(tag, m_crossing))) begin
        m_crossing = m_response_tag;
      end
      m_started = 1'b1;
    end
    m_response_valid = retire_done && m_request;
    m_response_usable = !retire_response.error && !retire_response.unwritten;
    m_response_pointer = retire_response.pointer;
    m_response_tag = m_request_tag;
    if (!m_request || retire_done) begin
      m_request_tag = model_target();
      m_request = 1'b1;
    end
    m_retention = int'(latency) + int'(config_bundle.window_before)
        + int'(config_bundle.window_after) + int'(config_bundle.search_late_bound) + D + 2;

    // ring contents
    if (accept_write) begin
      m_memory[m_write[RING_ADDR_W-1:0]] = write_codeword;
      m_memory_known[m_write[RING_ADDR_W-1:0]] = 1'b1;
      m_memory_crossing[m_write[RING_ADDR_W-1:0]] = tag;
    end
    m_write = write_next;
  endtask

  // STIMULUS
  task automatic advance_time_base();
    phase0 = !phase0;
    if (phase0) begin
      tag++;
      if (crossings < TAG_MODULUS) crossings++;
    end
    if (!rst_n) begin
      crossings = 0;
      foreach (index_written[i]) index_written[i] = 1'b0;
    end
    timebase.phase0 = phase0;
    timebase.tag = tag;
    timebase.crossings = CROSSINGS_W'(crossings);

    // collector index written at phase 0
    if (phase0 && rst_n) begin
      index_pointer[tag] = m_write;
      index_written[tag] = 1'b1;
    end
  endtask

  task automatic drive_write();
    logic [TAG_W-1:0] hit_tag;

    if (burst_left > 0) begin
      burst_left--;
      write_valid = 1'b1;
    end else if ($urandom_range(999) < burst_rate) begin
      burst_left  = burst_length;
      write_valid = 1'b1;
    end else begin
      write_valid = $urandom_range(99) < write_rate;
    end
    hit_tag = tag - TAG_W'(D) - TAG_W'($urandom_range(tag_spread));
    write_codeword = HIT_CODEWORD_W'({$urandom, $urandom});
    write_codeword.hit.tag = hit_tag;
  endtask

  task automatic drive_retire();
    retire_done = 1'b0;
    retire_response = unknown_response ? 'x : index_response_t'($urandom);
    if (!rst_n || !retire_request || phase0) return;
    if ((serve_wait + 1 < SERVE_LIMIT) && ($urandom_range(99) >= serve_rate)) begin
      serve_wait++;
      return;
    end
    serve_wait = 0;
    retire_done = 1'b1;
    retire_response.corrected = 1'b0;
    retire_response.unwritten = !index_written[retire_tag];
    retire_response.error = $urandom_range(99) < error_rate;
    if (!retire_response.unwritten && !retire_response.error) begin
      retire_response.pointer = index_pointer[retire_tag];
    end
    // a written entry holds known bits even when they do not decode
    if (unknown_response && retire_response.unwritten) retire_response.error = 1'bx;
    if (unknown_response && !retire_response.unwritten && retire_response.error) begin
      retire_response.pointer = RING_PTR_W'($urandom);
    end
    if (retire_response.unwritten) unwritten_responses++;
    if (retire_response.error) error_responses++;
  endtask

  // One read of the hits written during a crossing that has already ended.
  task automatic read_crossing(input logic [TAG_W-1:0] crossing);
    int held;
    logic [RING_PTR_W-1:0] offset;

    if (!index_written[crossing] || !index_written[crossing+1'b1]) return;
    if (age(tag, crossing) == 0) return;
    held = distance(index_pointer[crossing], index_pointer[crossing+1'b1]);
    if (held == 0) return;
    offset = RING_PTR_W'(held_cursor % held);
    engine_pending = 1'b1;
    engine_address = RING_ADDR_W'(index_pointer[crossing] + offset);
    engine_crossing = crossing;
    held_cursor++;
  endtask

  task automatic drive_read();
    int occupancy;
    int pick;

    occupancy = distance(m_retire, m_write);
    if (!engine_pending && (read_mode != 0) && ($urandom_range(99) < read_rate)) begin
      case (read_mode)
        1: begin
          if (occupancy > 0) begin
            engine_pending = 1'b1;
            engine_address = RING_ADDR_W'(m_retire + RING_PTR_W'($urandom_range(occupancy - 1)));
          end
        end
        2: begin
          if (occupancy >= 2) begin
            engine_pending = 1'b1;
            engine_address =
                RING_ADDR_W'(m_write - RING_PTR_W'(2 * $urandom_range((occupancy / 2) - 1) + 2));
          end
        end
        3: begin
          read_crossing(hold_tag);
        end
        default: begin
          if (younger_holds.size() != 0) begin
            pick = $urandom_range(younger_holds.size() - 1);
            read_crossing(younger_holds[pick] + TAG_W'($urandom_range(YOUNGER_SPAN - 1)));
          end
        end
      endcase
    end
    // an idle engine drives an unknown address
    read_valid   = engine_pending;
    read_address = engine_pending ? engine_address : 'x;
  endtask

  // A flip in one copy of the drop table, in the valid bit of a live range when there is one.
  task automatic flip_drop_table(input int copy);
    drop_table_t word;
    logic [$bits(drop_table_t)-1:0] bits;
    int live[$];
    int entry;

    word = dut.u_drop_table.u_table.copy_r[copy];
    for (int i = 0; i < LOSS_RANGES; i++) begin
      if (word.range[i].valid) live.push_back(i);
    end
    if (live.size() != 0 && $urandom_range(1) == 0) begin
      entry = live[$urandom_range(live.size()-1)];
      word.range[entry].valid ^= 1'b1;
      live_range_flips++;
    end else begin
      bits = word;
      bits[$urandom_range($bits(drop_table_t)-1)] ^= 1'b1;
      word = bits;
    end
    dut.u_drop_table.u_table.copy_r[copy] = word;
  endtask

  task automatic inject_upset();
    int which;
    int copy;
    int position;

    // Two upsets in consecutive cycles could hit one register twice before it is repaired.
    if ($urandom_range(999) >= upset_rate || !rst_n || m_upset_step) return;
    which = table_upsets ? 6 : $urandom_range(7);
    copy = $urandom_range(TMR_COPIES - 1);
    position = $urandom_range(RING_PTR_W + TAG_W + 2);
    case (which)
      0: dut.u_write_pointer.copy_r[copy][position%RING_PTR_W] ^= 1'b1;
      1: dut.u_retire_pointer.copy_r[copy][position%RING_PTR_W] ^= 1'b1;
      2: dut.u_crossing.copy_r[copy][position%(TAG_W+1)] ^= 1'b1;
      3: dut.u_request.copy_r[copy][position%(TAG_W+1)] ^= 1'b1;
      4: dut.u_response.copy_r[copy][position] ^= 1'b1;
      5: dut.u_read_stage.copy_r[copy][position%3] ^= 1'b1;
      7: dut.u_retention.copy_r[copy][position%TAG_W] ^= 1'b1;
      default: flip_drop_table(copy);
    endcase
    m_upset = 1'b1;
    upsets++;
  endtask

  // Live entries lie from the retire pointer up to the write pointer.
  function automatic bit live_address(input logic [RING_ADDR_W-1:0] address);
    int behind;

    behind = int'(RING_ADDR_W'(m_write[RING_ADDR_W-1:0] - address));
    if (behind == 0) behind = RING_DEPTH;
    return behind <= distance(m_retire, m_write);
  endfunction

  // One clock cycle: inputs change at the falling edge, checks follow once they settle.
  task automatic step();
    @(negedge clk);
    cycle++;
    // LATENCY is sampled at the end of each strobe cycle, as the timing unit samples commands
    if (!rst_n) begin
      latency = '0;
    end else if (phase0) begin
      latency = config_bundle.latency;
    end
    rst_n = rst_n_next;
    rst_tmr_n = {TMR_COPIES{rst_n}};
    config_bundle = settings;
    hold_valid = hold_valid_next;
    hold_tag = hold_tag_next;
    guard_valid = guard_valid_next;
    guard_tag = guard_tag_next;
    advance_time_base();
    drive_write();
    drive_retire();
    drive_read();
    inject_upset();
    #1;
    check_outputs();
    check_coverage();
    check_leaving();
    remember_ranges();

    // a refused read must go through on its retry
    if (read_valid && !read_ready && rst_n) begin
      if (engine_refused)
        mismatch("retried read", $sformatf("refused at %0h", read_address), "accepted");
      refused_reads++;
    end
    engine_refused = read_valid && !read_ready && rst_n;
    if (read_valid && read_ready) begin
      engine_pending = 1'b0;
      if (read_mode == 3) begin
        `CHECK_EQUAL("write crossing of the held entry", m_memory_crossing[read_address], hold_tag)
      end
      if (read_mode == 4) begin
        `CHECK_EQUAL("write crossing of the pending entry", m_memory_crossing[read_address],
                     engine_crossing)
        if (!live_address(read_address))
          mismatch("pending entry", $sformatf("%0h retired", read_address), "live");
      end
    end
    if (!rst_n) engine_pending = 1'b0;

    model_step();
  endtask

  task automatic run_crossings(input int count);
    repeat (2 * count) step();
  endtask

  task automatic quiet();
    write_rate = 0;
    burst_rate = 0;
    burst_left = 0;
    read_mode  = 0;
  endtask

  task automatic defaults();
    settings = '0;
    settings.latency = 16;
    settings.window_before = 1;
    settings.window_after = 1;
    settings.late_bound = 8;
    settings.search_late_bound = 8;
    settings.ring_busy_free = 100;
    write_rate = 40;
    burst_rate = 0;
    burst_length = 20;
    tag_spread = 8;
    read_mode = 1;
    read_rate = 50;
    serve_rate = 50;
    error_rate = 0;
    upset_rate = 0;
    table_upsets = 1'b0;
    unknown_response = 1'b0;
    younger_holds.delete();
    hold_valid_next = 1'b0;
    hold_tag_next = '0;
    guard_valid_next = 1'b0;
    guard_tag_next = '0;
    burst_left = 0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n_next = 1'b0;
    repeat (cycles) step();
    rst_n_next = 1'b1;
  endtask

  task automatic begin_test(input string name, input int seed);
    process::self().srandom(seed);
    void'($urandom(seed));
    test_errors = 0;
    refused_reads = 0;
    accepted_reads = 0;
    drops = 0;
    widenings = 0;
    openings = 0;
    clips = 0;
    leavings = 0;
    moves = 0;
    unwritten_responses = 0;
    error_responses = 0;
    upsets = 0;
    live_range_flips = 0;
    coverage_checks = 0;
    leaving_checks = 0;
    tags_given_up = 0;
    $display("test %s", name);
    defaults();
  endtask

  task automatic end_test(input string name, input bit goal, input string goal_text);
    $display("  reads %0d (refused %0d), moves %0d, responses unwritten %0d, uncorrectable %0d",
             accepted_reads, refused_reads, moves, unwritten_responses, error_responses);
    $display("  drops %0d, ranges opened %0d, widened %0d, clipped %0d, left %0d, upsets %0d",
             drops, openings, widenings, clips, leavings, upsets);
    if (live_range_flips != 0)
      $display("  flipped valid bits of live drop ranges %0d", live_range_flips);
    if (leaving_checks != 0)
      $display("  covered tags checked on a range change %0d, given up past the limit %0d",
               leaving_checks, tags_given_up);
    if (!goal) begin
      test_errors++;
      errors++;
      $display("  goal not reached: %s", goal_text);
    end
    if (test_errors == 0) begin
      passed++;
      $display("  PASS %s", name);
    end else begin
      failed++;
      $display("  FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // Pointers compare as distances behind the write pointer.
  function automatic bit newer(input logic [RING_PTR_W-1:0] pointer,
                               input logic [RING_PTR_W-1:0] than);
    return distance(pointer, write_pointer) < distance(than, write_pointer);
  endfunction

  function automatic bit retired_past(input logic [RING_PTR_W-1:0] pointer);
    return !newer(pointer, retire_pointer);
  endfunction

  // Wait until the retire pointer has passed the given ring pointer.
  task automatic wait_retired(input logic [RING_PTR_W-1:0] pointer, input int crossings_limit,
                              output bit retired);
    retired = 1'b0;
    for (int i = 0; i < 2 * crossings_limit; i++) begin
      step();
      if (retired_past(pointer)) begin
        retired = 1'b1;
        return;
      end
    end
  endtask

  // TESTS
  task automatic test_first_crossings();
    bit moved_early;
    int first_move;

    begin_test("first_crossings", 11);
    tag = 10'd1000;
    apply_reset(3);
    moved_early = 1'b0;
    first_move  = -1;
    for (int i = 0; i < 2 * 120; i++) begin
      step();
      if (m_started && first_move < 0) first_move = i / 2;
      if (m_started && (crossings <= retention())) moved_early = 1'b1;
    end
    end_test("first_crossings",
             !moved_early && (unwritten_responses > 0) && (first_move > 0)
             && (first_move <= retention() + 2 * SERVE_LIMIT + 2),
             "unwritten entries answered first, retirement started once the index was written");
  endtask

  task automatic test_collisions();
    begin_test("collisions", 22);
    apply_reset(2);
    write_rate = 50;
    burst_rate = 20;
    burst_length = 40;
    read_mode = 2;
    read_rate = 90;
    run_crossings(1500);
    end_test("collisions", (refused_reads > 200) && (accepted_reads > 1000),
             "same-bank reads refused and retried");
  endtask

  task automatic test_retire_random();
    begin_test("retire_random", 33);
    apply_reset(2);
    write_rate = 60;
    burst_rate = 5;
    read_rate  = 70;
    for (int phase = 0; phase < 12; phase++) begin
      settings.latency = LATENCY_W'($urandom_range(LATENCY_MAX, LATENCY_MIN));
      settings.window_before = WINDOW_W'($urandom_range(7));
      settings.window_after = WINDOW_W'($urandom_range(7));
      settings.search_late_bound = LATE_BOUND_W'($urandom_range(15));
      settings.ring_busy_free = RING_PTR_W'($urandom_range(1100));
      write_rate = $urandom_range(90, 10);
      run_crossings(400);
    end
    end_test("retire_random", (moves > 500) && (accepted_reads > 3000),
             "retire pointer followed the index across settings");
  endtask

  task automatic test_hold();
    logic [TAG_W-1:0] held;
    logic [RING_PTR_W-1:0] held_end;
    bit passed_hold;
    bit retired_after_release;
    bit retired_after_expiry;
    bit kept_to_expiry;
    bit followed_expiry;

    begin_test("hold", 44);
    apply_reset(2);
    write_rate = 30;
    run_crossings(80);

    // hold a recent crossing
    held = tag - 10'd5;
    hold_valid_next = 1'b1;
    hold_tag_next = held;
    read_mode = 3;
    read_rate = 60;
    passed_hold = 1'b0;
    for (int i = 0; i < 2 * 600; i++) begin
      step();
      if (newer(retire_pointer, index_pointer[held])) passed_hold = 1'b1;
    end
    held_end = index_pointer[held+1'b1];

    // release
    hold_valid_next = 1'b0;
    read_mode = 1;
    wait_retired(held_end, retention() + 2 * SERVE_LIMIT + 2, retired_after_release);

    // A hold kept past the expiry age gives up its own crossing, but retirement then stops at
    // the expiry age rather than jumping to the retention horizon.
    held = tag - 10'd5;
    hold_tag_next = held;
    hold_valid_next = 1'b1;
    // run until the hold is five crossings short of the expiry age
    for (int i = 0; i < 2 * (EXPIRY_AGE - 10); i++) begin
      step();
      if (newer(retire_pointer, index_pointer[held])) passed_hold = 1'b1;
    end
    held_end = index_pointer[held+1'b1];
    wait_retired(held_end, 2 * SERVE_LIMIT + 10, retired_after_expiry);
    kept_to_expiry = 1'b1;
    for (int i = 0; i < 2 * 40; i++) begin
      step();
      if (newer(retire_pointer, index_pointer[tag-TAG_W'(EXPIRY_AGE)])) kept_to_expiry = 1'b0;
    end
    followed_expiry = age(tag, retire_crossing) <= TAG_W'(EXPIRY_AGE + 2 * SERVE_LIMIT + 2);
    hold_valid_next = 1'b0;
    run_crossings(20);
    end_test("hold",
             !passed_hold && retired_after_release && retired_after_expiry && kept_to_expiry
             && followed_expiry && (accepted_reads > 200),
             "held crossing kept and read, released, retirement stopped at the expiry age");
  endtask

  // Data of a younger pending trigger must not be retired while it waits. Only crossings that
  // have begun since the oldest one in play are checked.
  task automatic check_younger_kept(input logic [TAG_W-1:0] oldest);
    foreach (younger_holds[i]) begin
      logic [TAG_W-1:0] crossing;
      logic [RING_PTR_W-1:0] first_entry;

      crossing = younger_holds[i];
      first_entry = index_pointer[crossing];
      if ((age(tag, crossing) < age(tag, oldest)) && newer(retire_pointer, first_entry)) begin
        mismatch($sformatf("retire pointer past crossing %0h", crossing), $sformatf(
                 "%0h", retire_pointer), $sformatf("%0h at most", first_entry));
      end
    end
  endtask

  // The engine holds an old trigger past the expiry age while two younger ones wait behind it,
  // then moves on to each in turn. Their crossings are read throughout.
  task automatic test_hold_past_expiry();
    logic [TAG_W-1:0] oldest;
    logic [TAG_W-1:0] first;
    logic [TAG_W-1:0] second;
    bit followed_expiry;
    bit held_first;
    bit retired_first;
    bit retired_second;

    begin_test("hold_past_expiry", 111);
    apply_reset(2);
    write_rate = 30;
    run_crossings(40);

    oldest = tag - 10'd5;
    first = oldest + 10'd200;
    second = oldest + 10'd400;
    younger_holds = '{first, second};
    hold_tag_next = oldest;
    hold_valid_next = 1'b1;
    read_mode = 4;
    read_rate = 60;
    repeat (2 * 995) begin
      step();
      check_younger_kept(oldest);
    end
    followed_expiry = (age(tag, retire_crossing) >= TAG_W'(EXPIRY_AGE)) &&
        (age(tag, retire_crossing) <= TAG_W'(EXPIRY_AGE + 2 * SERVE_LIMIT + 2));

    // the engine moves on to the first younger trigger
    hold_tag_next = first;
    for (int i = 0; i < 2 * 100; i++) begin
      step();
      check_younger_kept(first);
    end
    held_first = retire_crossing == first;

    // then to the second, which releases the first
    hold_tag_next = second;
    younger_holds = '{second};
    wait_retired(index_pointer[first+1'b1], 2 * SERVE_LIMIT + 2, retired_first);
    for (int i = 0; i < 2 * 100; i++) begin
      step();
      check_younger_kept(first);
    end

    // and finishes
    hold_valid_next = 1'b0;
    younger_holds.delete();
    read_mode = 1;
    wait_retired(index_pointer[second+1'b1], retention() + 2 * SERVE_LIMIT + 2, retired_second);
    end_test(
        "hold_past_expiry",
        followed_expiry && held_first && retired_first && retired_second && (accepted_reads > 200),
        "younger crossings kept and read past the old hold's expiry, retired after release");
  endtask

  task automatic test_ring_full();
    begin_test("ring_full", 55);
    apply_reset(2);
    settings.latency = 480;
    settings.window_before = 7;
    settings.window_after = 7;
    settings.search_late_bound = 15;
    settings.ring_busy_free = 200;
    tag_spread = 15;
    write_rate = 0;
    burst_rate = 30;
    burst_length = 80;
    for (int episode = 0; episode < 6; episode++) begin
      // hold recent data, so the ring fills and drops in bursts
      hold_tag_next   = tag - 10'd4;
      hold_valid_next = 1'b1;
      run_crossings(900);
      hold_valid_next = 1'b0;
      run_crossings($urandom_range(600, 100));
    end
    burst_rate = 0;
    run_crossings(1100);
    end_test("ring_full",
             (drops > 1000) && (widenings > 5) && (openings > 8) && (clips > 0)
             && (leavings > 8) && (coverage_checks > 10000) && (leaving_checks > 10000)
             && (tags_given_up > 0),
             "drops entered, widened, clipped and left, no covered tag given up early");
  endtask

  task automatic test_uncorrectable();
    begin_test("uncorrectable", 66);
    apply_reset(2);
    write_rate = 60;
    error_rate = 40;
    run_crossings(2000);
    end_test("uncorrectable", (error_responses > 100) && (moves > 100),
             "retirement went on past uncorrectable responses");
  endtask

  // After reset from X the index shows unwritten RAM words, so the response is unknown outside
  // done pulses, and its pointer and error flag are unknown in answers for unwritten entries.
  // The mismatch step and the pointers must stay known.
  task automatic test_unknown_response();
    begin_test("unknown_response", 77);
    apply_reset(2);
    write_rate = 60;
    error_rate = 20;
    unknown_response = 1'b1;
    run_crossings(2000);
    end_test("unknown_response",
             (unwritten_responses > 0) && (error_responses > 100) && (moves > 100),
             "retirement went on with unknown response fields");
  endtask

  task automatic test_reset_traffic();
    bit ok;

    begin_test("reset_traffic", 77);
    ok = 1'b1;
    for (int round = 0; round < 24; round++) begin
      apply_reset($urandom_range(4, 1));

      // access in the first cycle after reset
      engine_pending = 1'b1;
      engine_address = RING_ADDR_W'(round % 2);
      burst_left = 1;
      step();
      if (round % 2 == 1 && !read_ready) ok = 1'b0;
      if (round % 2 == 0 && read_ready) ok = 1'b0;

      write_rate = $urandom_range(90, 20);
      burst_rate = 10;
      settings.latency = LATENCY_W'($urandom_range(LATENCY_MAX, LATENCY_MIN));
      if ($urandom_range(1) == 1) begin
        hold_tag_next   = tag - 10'd3;
        hold_valid_next = 1'b1;
      end else begin
        hold_valid_next = 1'b0;
      end
      repeat ($urandom_range(3000, 10)) step();
    end
    end_test("reset_traffic", ok && (drops > 0) && (accepted_reads > 1000),
             "first-cycle accesses and resets under traffic");
  endtask

  task automatic test_upsets();
    begin_test("upsets", 88);
    apply_reset(2);
    write_rate = 60;
    burst_rate = 5;
    upset_rate = 20;
    error_rate = 10;
    run_crossings(4000);
    end_test("upsets", upsets > 100, "single-copy upsets voted out and counted");
  endtask

  // Flips in single copies of the drop table while it holds live ranges.
  task automatic test_drop_table_upsets();
    begin_test("drop_table_upsets", 121);
    apply_reset(2);
    settings.latency = 480;
    settings.window_before = 7;
    settings.window_after = 7;
    settings.search_late_bound = 15;
    settings.ring_busy_free = 200;
    tag_spread = 15;
    write_rate = 0;
    burst_rate = 30;
    burst_length = 80;
    table_upsets = 1'b1;
    upset_rate = 20;
    for (int episode = 0; episode < 3; episode++) begin
      hold_tag_next   = tag - 10'd4;
      hold_valid_next = 1'b1;
      run_crossings(900);
      hold_valid_next = 1'b0;
      run_crossings(300);
    end
    upset_rate = 0;
    burst_rate = 0;
    run_crossings(600);
    end_test("drop_table_upsets",
             (drops > 300) && (live_range_flips > 20) && (coverage_checks > 10000)
             && (leaving_checks > 10000) && (tags_given_up > 0),
             "live drop ranges kept through single-copy flips, each counted");
  endtask

  // LATENCY is raised on a drained ring. The index then answers older crossings with the retire
  // pointer itself, and the retire crossing must stay where it is.
  task automatic test_crossing_forward();
    logic [TAG_W-1:0] previous_crossing;
    int steps_back;
    int moves_before;

    begin_test("crossing_forward", 141);
    apply_reset(2);
    write_rate = 40;
    run_crossings(100);
    quiet();
    run_crossings(60);
    moves_before = moves;
    settings.latency = 300;
    steps_back = 0;
    previous_crossing = retire_crossing;
    repeat (2 * 400) begin
      step();
      if (age(tag, retire_crossing) > age(tag, previous_crossing)) steps_back++;
      previous_crossing = retire_crossing;
    end
    if (steps_back != 0) $display("  retire crossing stepped back %0d times", steps_back);
    end_test("crossing_forward", (steps_back == 0) && (moves_before > 20),
             "retire crossing kept while older crossings were answered at the retire pointer");
  endtask

  // The matcher's guard holds retirement like an engine hold, and the older of the two wins. A
  // LATENCY lowered after the guard was placed retires only up to the guard. Random holds, guards
  // and settings follow, with every request held to the model.
  task automatic test_guard();
    logic [TAG_W-1:0] guarded;
    bit passed_guard;
    bit stopped_at_guard;
    bit retired_after_release;

    begin_test("guard", 151);
    apply_reset(2);
    settings.latency = 300;
    write_rate = 30;
    run_crossings(400);
    guarded = tag - 10'd290;
    guard_tag_next = guarded;
    guard_valid_next = 1'b1;
    run_crossings(2);
    settings.latency = 16;
    passed_guard = 1'b0;
    for (int i = 0; i < 2 * 300; i++) begin
      step();
      if (newer(retire_pointer, index_pointer[guarded])) passed_guard = 1'b1;
      // a younger hold changes nothing
      if (i == 200) begin
        hold_tag_next   = guarded + 10'd40;
        hold_valid_next = 1'b1;
      end
    end
    stopped_at_guard = retire_crossing == guarded;

    // an older hold keeps retirement where it is, and the release lets it go on
    hold_tag_next = guarded - 10'd20;
    run_crossings(20);
    guard_valid_next = 1'b0;
    hold_valid_next  = 1'b0;
    wait_retired(index_pointer[guarded+1'b1], retention() + 2 * SERVE_LIMIT + 2,
                 retired_after_release);

    for (int phase = 0; phase < 40; phase++) begin
      settings.latency = LATENCY_W'($urandom_range(LATENCY_MAX, LATENCY_MIN));
      settings.window_before = WINDOW_W'($urandom_range(7));
      settings.window_after = WINDOW_W'($urandom_range(7));
      hold_valid_next = 1'($urandom_range(1));
      hold_tag_next = tag - TAG_W'($urandom_range(1000));
      guard_valid_next = 1'($urandom_range(1));
      guard_tag_next = tag - TAG_W'($urandom_range(1000));
      run_crossings($urandom_range(60, 5));
    end
    end_test("guard",
             !passed_guard && stopped_at_guard && retired_after_release && (moves > 100),
             "retirement stopped at the guard, the older of hold and guard held it, released");
  endtask

  task automatic test_quiet_ring();
    begin_test("quiet_ring", 99);
    apply_reset(2);
    quiet();
    run_crossings(1500);
    end_test("quiet_ring", (write_pointer == 0) && (retire_pointer == 0) && m_started,
             "an empty ring retires without moving");
  endtask

  // MAIN
  initial begin
    cycle = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    tag = '0;
    phase0 = 1'b0;
    crossings = 0;
    serve_wait = 0;
    engine_pending = 1'b0;
    engine_refused = 1'b0;
    held_cursor = 0;
    m_upset = 1'b0;
    foreach (m_memory_known[i]) m_memory_known[i] = 1'b0;
    foreach (index_written[i]) index_written[i] = 1'b0;
    defaults();
    config_bundle = settings;
    hold_valid = 1'b0;
    hold_tag = '0;
    guard_valid = 1'b0;
    guard_tag = '0;
    latency = '0;
    rst_n = 1'b0;
    rst_n_next = 1'b0;
    rst_tmr_n = '0;
    write_valid = 1'b0;
    write_codeword = '0;
    retire_done = 1'b0;
    retire_response = '0;
    read_valid = 1'b0;
    read_address = '0;
    timebase = '0;
    model_reset();

    test_first_crossings();
    test_collisions();
    test_retire_random();
    test_hold();
    test_ring_full();
    test_uncorrectable();
    test_unknown_response();
    test_reset_traffic();
    test_upsets();
    test_quiet_ring();
    test_hold_past_expiry();
    test_drop_table_upsets();
    test_crossing_forward();
    test_guard();
    $finish(0);
  end

  // The summary comes last, after the simulator's own finish message.
  final begin
    if (passed + failed != TESTS) begin
      $display("only %0d of %0d tests ran", passed + failed, TESTS);
      failed = TESTS - passed;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $fflush();
    if (failed != 0) exit(1);
  end

endmodule
