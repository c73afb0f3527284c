// Loop and index variables are ints, wider than the indexes they select.
/* verilator lint_off UNUSEDSIGNAL */
module tb_collector;

  import fv_pkg::*;

  localparam int D = READOUT_DELAY;
  localparam int FIFO_DEPTH = 4;
  localparam int QUADRANT_COLUMNS = COLUMNS_PER_QUADRANT;
  localparam int QUADRANT_PIXELS = COLUMNS_PER_QUADRANT * ROWS;
  localparam int STAMPS = 1 << STAMP_W;
  localparam int DRAIN_CYCLES = 300;
  localparam longint RETIRE_LATENCY_MAX = 10;  // request to done, lookups contending in every slot
  localparam longint DROP_REPORT_WINDOW = 200;
  localparam int RETIRE = 0;
  localparam int LOOKUP = 1;
  localparam int SEED = 5381;
  localparam int RESET_EXIT_TAGS = 4;  // crossings read back after the reset exit

  typedef enum int {
    PENDING,
    SENT,
    WRITTEN,
    LATE_LATCH,
    LATE_DROP,
    LOST,
    DISCARDED
  } outcome_e;

  typedef struct {
    int pixel;
    logic [TDC_W-1:0] tdc;
    int tag;
    outcome_e outcome;
    longint capture_cycle;
    longint crossing;
    longint end_cycle;
    bit bound_stable;
    int late_bound;
  } record_t;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic [TMR_COPIES-1:0] rst_tmr_n;
  logic [TMR_COPIES-1:0] release_tmr_n;
  timebase_t timebase;
  config_t configuration;
  logic [PIXELS-1:0] fe_hit;
  logic [PIXELS-1:0][TOA_W-1:0] fe_toa;
  logic [PIXELS-1:0][TOT_W-1:0] fe_tot;
  logic [PIXELS-1:0][CAL_W-1:0] fe_cal;
  logic [COLUMNS-1:0] column_valid;
  column_hit_t [COLUMNS-1:0] column_hit;
  logic [COLUMNS-1:0] column_ready;
  logic [COLUMNS-1:0] column_late;
  logic [QUADRANT_COLUMNS-1:0] collector_ready;
  logic [COLUMNS-1:0] other_ready;
  logic hit_count_valid;
  logic [HIT_COUNT_W-1:0] hit_count;
  logic [TAG_W-1:0] hit_count_tag;
  logic lost_clear;
  logic [PIXELS-1:0][7:0] lost_count;
  count_steps_t readout_steps;
  count_steps_t collector_steps;
  logic write_valid;
  hit_codeword_t write_codeword;
  logic [RING_PTR_W-1:0] write_pointer;
  logic late_valid;
  logic [TAG_W-1:0] late_tag;
  logic retire_request;
  logic [TAG_W-1:0] retire_tag;
  logic retire_done;
  index_response_t retire_response;
  logic lookup_request;
  logic [TAG_W-1:0] lookup_tag;
  logic lookup_done;
  index_response_t lookup_response;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign column_ready = {other_ready[COLUMNS-1:QUADRANT_COLUMNS], collector_ready};

  fv_column_readout u_readout (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (configuration),
      .i_fe_hit         (fe_hit),
      .i_fe_toa         (fe_toa),
      .i_fe_tot         (fe_tot),
      .i_fe_cal         (fe_cal),
      .o_column_valid   (column_valid),
      .o_column_hit     (column_hit),
      .i_column_ready   (column_ready),
      .o_column_late    (column_late),
      .o_hit_count_valid(hit_count_valid),
      .o_hit_count      (hit_count),
      .o_hit_count_tag  (hit_count_tag),
      .i_lost_clear     (lost_clear),
      .o_lost_count     (lost_count),
      .o_count_steps    (readout_steps)
  );

  fv_quadrant_collector #(
      .QUADRANT(0)
  ) u_collector (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (configuration),
      .i_column_valid   (column_valid[QUADRANT_COLUMNS-1:0]),
      .i_column_hit     (column_hit[QUADRANT_COLUMNS-1:0]),
      .o_column_ready   (collector_ready),
      .i_column_late    (column_late[QUADRANT_COLUMNS-1:0]),
      .o_write_valid    (write_valid),
      .o_write_codeword (write_codeword),
      .i_write_pointer  (write_pointer),
      .o_late_valid     (late_valid),
      .o_late_tag       (late_tag),
      .i_retire_request (retire_request),
      .i_retire_tag     (retire_tag),
      .o_retire_done    (retire_done),
      .o_retire_response(retire_response),
      .i_lookup_request (lookup_request),
      .i_lookup_tag     (lookup_tag),
      .o_lookup_done    (lookup_done),
      .o_lookup_response(lookup_response),
      .o_count_steps    (collector_steps)
  );

  // CHECKS
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  string scenario = "start";

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d [%s] %s", cycle, scenario, what);
    end
  endfunction

  // Extended Hamming code written out here: data bits fill the positions that are not powers of
  // two, check j covers the positions with bit j set, and the top bit is the overall parity.
  function automatic logic [HIT_CODE_W-1:0] expected_hit_code(input logic [HIT_W-1:0] data);
    logic [HIT_CODE_W-2:0] checks;
    int position;
    int placed;
    checks   = '0;
    position = 0;
    placed   = 0;
    while (placed < HIT_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data[placed]) checks ^= (HIT_CODE_W - 1)'(position);
        placed++;
      end
    end
    return {(^data) ^ (^checks), checks};
  endfunction

  function automatic int wrap_tag(input int value);
    return ((value % TAG_MODULUS) + TAG_MODULUS) % TAG_MODULUS;
  endfunction

  // STIMULUS CONTROLS
  bit stim_reset = 1'b1;

  // The run flags take the reset chains one stage early. The reset applied after the next rising
  // edge is already set before it.
  assign release_tmr_n = {TMR_COPIES{!stim_reset}};
  int hit_permille_quadrant = 0;
  int hit_permille_other = 0;
  bit burst_next = 1'b0;
  bit double_burst_next = 1'b0;
  int late_bound_setting = 8;
  int other_ready_permille = 1000;
  int lost_clear_permille = 0;
  int request_mode[2] = '{0, 0};  // 0 idle, 1 random gaps, 2 back to back
  int sram_upset_permille = 0;
  int tmr_upset_permille = 0;
  longint bound_change_cycle = -1;

  // Strobe errors lengthen a crossing by one or two cycles, at random or in a directed case. The
  // case hits a few pixels in crossing x and lengthens crossing x + strobe_case_offset.
  int lengthen_permille = 0;
  bit strobe_case_next = 1'b0;
  int strobe_case_pixels[$];
  int strobe_case_offset = 0;
  int strobe_case_extra = 0;
  longint strobe_case_crossing = -1;

  // The chip's reset comes from a synchronizer and changes at the rising edge. While edge_reset
  // is set, the reset is applied there instead of just after the edge.
  bit edge_reset = 1'b0;

  always @(posedge clk) begin
    if (edge_reset) begin
      rst_n <= !stim_reset;
      rst_tmr_n <= {TMR_COPIES{!stim_reset}};
    end
  end

  // TIME BASE, RING STAND-IN AND REQUESTERS
  bit phase0 = 1'b0;
  int tag_now = 0;
  int crossings_now = 0;
  int extra_cycles = 0;
  longint crossing_count = 0;  // crossings since the start, never wrapped
  longint crossing_start[longint];
  int ring_pointer = 0;
  bit write_seen = 1'b0;
  bit request_valid[2];
  int request_tag[2];
  int request_gap[2];
  longint request_start[2];
  longint last_upset_cycle = -10;

  // REFERENCE MODEL STATE
  record_t records[$];
  int key_to_record[logic [HIT_W-1:0]];
  bit latch_valid[PIXELS];
  int latch_record[PIXELS];
  int token[COLUMNS];
  bit bus_valid[COLUMNS];
  int bus_record[COLUMNS];
  bit expect_column_late[COLUMNS];
  int lost_model[PIXELS];
  int fifo[QUADRANT_COLUMNS][$];
  int merge_pointer;
  bit merge_valid;
  int merge_record;
  bit extend_valid;
  int extend_record;
  bit write_full;
  int write_record;
  int write_bound;
  int late_bound_last;
  bit check_slot;
  bit check_expected;
  int check_tag;
  bit count_valid[2];
  int count_value[2];
  int count_tag[2];
  longint report_cycles[int][$];
  longint report_allowed[int];  // tags that may be reported outside a check, and when
  int last_check_bound = -1;
  string check_source;

  // index model
  int index_pointer[TAG_MODULUS];
  bit index_written[TAG_MODULUS];
  int index_flips[TAG_MODULUS];
  longint index_cycle[TAG_MODULUS];
  int upset_tags[$];
  int retire_wait;
  bit slot_valid[3];
  int slot_owner[3];
  index_response_t slot_response[3];
  int slot_tag[3];

  // epoch totals: model against the count steps
  longint model_lost_total;
  longint model_late_total;
  longint model_tmr_total;
  longint model_index_corrected;
  longint model_index_uncorrectable;
  longint dut_steps[COUNTERS];
  bit epoch_counts_valid;
  int epoch_first_record;

  // burst bookkeeping
  int burst_bounds[4] = '{0, 8, 15, 0};
  int burst_tag = -1;
  int burst_written;
  int burst_late;
  int burst_lost;

  // special cases reached
  longint seen_pending_reports;
  longint seen_passed_over;
  longint seen_bus_late;
  longint seen_unwritten;
  longint seen_corrected;
  longint seen_uncorrectable;
  longint seen_lost_clears;

  // slot statistics
  longint retire_served;
  longint lookup_served;
  longint retire_latency_max;
  int cycle_in_reset = 0;

  function automatic int age_of(input int record);
    return wrap_tag(tag_now - records[record].tag);
  endfunction

  task automatic reset_model();
    for (int index = epoch_first_record; index < records.size(); index++) begin
      if (records[index].outcome == PENDING) records[index].outcome = DISCARDED;
    end
    key_to_record.delete();
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      latch_valid[pixel] = 1'b0;
      lost_model[pixel]  = 0;
    end
    for (int column = 0; column < COLUMNS; column++) begin
      token[column] = 0;
      bus_valid[column] = 1'b0;
      expect_column_late[column] = 1'b0;
    end
    for (int column = 0; column < QUADRANT_COLUMNS; column++) fifo[column].delete();
    merge_pointer = 0;
    merge_valid = 1'b0;
    extend_valid = 1'b0;
    write_full = 1'b0;
    check_slot = 1'b0;
    check_expected = 1'b0;
    last_check_bound = -1;
    count_valid = '{0, 0};
    for (int tag = 0; tag < TAG_MODULUS; tag++) begin
      index_written[tag] = 1'b0;
      index_flips[tag]   = 0;
    end
    upset_tags.delete();
    retire_wait = 0;
    slot_valid  = '{0, 0, 0};
  endtask

  // INPUTS FOR ONE CYCLE
  task automatic choose_request(input int owner);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 15 && upset_tags.size() != 0) begin
      request_tag[owner] = upset_tags[$urandom_range(0, upset_tags.size()-1)];
    end else if (pick < 30) begin
      request_tag[owner] = $urandom_range(0, TAG_MODULUS - 1);
    end else begin
      request_tag[owner] = wrap_tag(tag_now - $urandom_range(0, 40));
    end
    request_valid[owner] = 1'b1;
    request_start[owner] = cycle;
  endtask

  task automatic inject_tmr_upset();
    int choice;
    int copy;
    int position;
    choice = $urandom_range(0, 7);
    copy = $urandom_range(0, TMR_COPIES - 1);
    position = $urandom_range(0, 15);
    case (choice)
      0: u_readout.g_column[0].u_column.u_control.copy_r[copy][position%(ROW_W+1)] ^= 1'b1;
      1: u_readout.g_column[2].u_column.u_control.copy_r[copy][position%(ROW_W+1)] ^= 1'b1;
      2: u_readout.g_column[9].u_column.u_control.copy_r[copy][position%(ROW_W+1)] ^= 1'b1;
      3: u_collector.g_fifo[0].u_fifo.u_pointers.copy_r[copy][position%6] ^= 1'b1;
      4: u_collector.g_fifo[3].u_fifo.u_pointers.copy_r[copy][position%6] ^= 1'b1;
      5: u_collector.u_control.copy_r[copy][position%5] ^= 1'b1;
      6: u_collector.u_index.u_slot_state.copy_r[copy][position%6] ^= 1'b1;
      default: u_readout.g_column[15].u_column.u_control.copy_r[copy][position%(ROW_W+1)] ^= 1'b1;
    endcase
    model_tmr_total++;
  endtask

  task automatic inject_sram_upset();
    int tag;
    int first;
    int second;
    logic [INDEX_WORD_W-1:0] flips;
    tag = wrap_tag(tag_now - $urandom_range(2, 60));
    if (!index_written[tag] || index_flips[tag] != 0) return;
    first = $urandom_range(0, INDEX_WORD_W - 1);
    second = (first + $urandom_range(1, INDEX_WORD_W - 1)) % INDEX_WORD_W;
    flips = '0;
    flips[first] = 1'b1;
    index_flips[tag] = 1;
    if ($urandom_range(0, 2) == 0) begin
      flips[second] = 1'b1;
      index_flips[tag] = 2;
    end
    u_collector.u_index.u_index.u_model.memory[tag] ^= flips;
    upset_tags.push_back(tag);
    if (upset_tags.size() > 16) void'(upset_tags.pop_front());
  endtask

  task automatic apply_inputs();
    rst_n = !stim_reset;
    rst_tmr_n = {TMR_COPIES{rst_n}};

    // time base
    if (!phase0 && extra_cycles > 0) begin
      extra_cycles--;
    end else begin
      phase0 = !phase0;
    end
    if (!rst_n) begin
      tag_now = 0;
      crossings_now = 0;
      extra_cycles = 0;
    end else if (phase0) begin
      tag_now = wrap_tag(tag_now + 1);
      if (crossings_now < TAG_MODULUS) crossings_now++;
      crossing_count++;
      crossing_start[crossing_count] = cycle;
      if (strobe_case_next) strobe_case_crossing = crossing_count;
      if (strobe_case_crossing >= 0
          && crossing_count == strobe_case_crossing + longint'(strobe_case_offset)) begin
        extra_cycles = strobe_case_extra;
      end else if (lengthen_permille > 0 && $urandom_range(0, 999) < lengthen_permille) begin
        extra_cycles = $urandom_range(1, 2);
      end
    end
    timebase.phase0 = phase0;
    timebase.tag = TAG_W'(tag_now);
    timebase.crossings = CROSSINGS_W'(crossings_now);
    if (int'(configuration.late_bound) != late_bound_setting) bound_change_cycle = cycle;
    configuration.late_bound = LATE_BOUND_W'(late_bound_setting);

    // ring stand-in
    if (!rst_n) begin
      ring_pointer = 0;
    end else if (write_seen) begin
      ring_pointer = (ring_pointer + 1) % (2 * RING_DEPTH);
    end
    write_pointer = RING_PTR_W'(ring_pointer);

    // front end
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      int permille;
      fe_toa[pixel] = TOA_W'($urandom);
      fe_tot[pixel] = TOT_W'($urandom);
      fe_cal[pixel] = CAL_W'($urandom);
      permille = (pixel < QUADRANT_PIXELS) ? hit_permille_quadrant : hit_permille_other;
      fe_hit[pixel] = ($urandom_range(0, 999) < permille);
      if (pixel < QUADRANT_PIXELS && (burst_next || double_burst_next) && phase0)
        fe_hit[pixel] = 1'b1;
      if (strobe_case_next && phase0 && rst_n) begin
        foreach (strobe_case_pixels[index]) begin
          if (strobe_case_pixels[index] == pixel) fe_hit[pixel] = 1'b1;
        end
      end
      // off-strobe flags must be ignored
      if (!phase0 && $urandom_range(0, 3) == 0) fe_hit[pixel] = 1'b1;
    end
    if (phase0 && burst_next) begin
      burst_next = 1'b0;
      burst_tag = tag_now;
      burst_written = 0;
      burst_late = 0;
      burst_lost = 0;
    end
    if (phase0 && rst_n && strobe_case_next) begin
      strobe_case_next = 1'b0;
      burst_tag = tag_now;
      burst_written = 0;
      burst_late = 0;
      burst_lost = 0;
    end
    if (phase0 && double_burst_next && !burst_next) begin
      double_burst_next = 1'b0;
      burst_next = 1'b1;
    end

    for (int column = QUADRANT_COLUMNS; column < COLUMNS; column++) begin
      other_ready[column] = ($urandom_range(0, 999) < other_ready_permille);
    end
    other_ready[QUADRANT_COLUMNS-1:0] = '0;
    lost_clear = rst_n && ($urandom_range(0, 999) < lost_clear_permille);

    // requesters
    for (int owner = 0; owner < 2; owner++) begin
      if (!rst_n) begin
        request_valid[owner] = 1'b0;
        request_gap[owner]   = 0;
      end else if (!request_valid[owner]) begin
        if (request_gap[owner] > 0) begin
          request_gap[owner]--;
        end else if (request_mode[owner] != 0) begin
          choose_request(owner);
        end
      end
    end
    retire_request = request_valid[RETIRE];
    retire_tag = TAG_W'(request_tag[RETIRE]);
    lookup_request = request_valid[LOOKUP];
    lookup_tag = TAG_W'(request_tag[LOOKUP]);

    // upsets, kept apart so that each one is repaired before the next
    if (rst_n && cycle - last_upset_cycle > 3) begin
      if ($urandom_range(0, 999) < tmr_upset_permille) begin
        inject_tmr_upset();
        last_upset_cycle = cycle;
      end else if ($urandom_range(0, 999) < sram_upset_permille) begin
        inject_sram_upset();
        last_upset_cycle = cycle;
      end
    end
  endtask

  // MODEL STEP AND COMPARISON
  task automatic evaluate();
    int late_tag_now;
    bit write_hold;
    bit write_now;
    bit write_drop;
    bit late_now[PIXELS];
    bit bus_late[COLUMNS];
    bit transfer[COLUMNS];
    bit ready_model[COLUMNS];
    bit check_found;
    int flags;

    // accumulate count steps
    for (int counter = 0; counter < COUNTERS; counter++) begin
      dut_steps[counter] += longint'(readout_steps[counter]) + longint'(collector_steps[counter]);
    end
    // The steps trail the events by a backlog that saturates at 65,535 like the counters.
    check(
        model_lost_total - dut_steps[COUNT_LOST_HITS] < 60000
          && model_late_total - dut_steps[COUNT_LATE_HITS] < 60000,
        "loss backlog stays inside the counter range");
    check(readout_steps[COUNT_INDEX_CORRECTED] == 0 && collector_steps[COUNT_LOST_HITS] == 0,
          "count steps outside each unit's fields");

    // The write stage classes its hit with the late bound of the cycle before.
    write_bound = late_bound_last;
    late_bound_last = int'(configuration.late_bound);

    if (!rst_n) begin
      check(collector_ready == '0, "column ready low in reset");
      check(!retire_done && !lookup_done || cycle_in_reset == 0, "no index response in reset");
      reset_model();
      write_seen = 1'b0;
      cycle_in_reset++;
      return;
    end
    cycle_in_reset = 0;

    late_tag_now   = wrap_tag(tag_now - D - late_bound_setting - 1);

    // registered outputs against the model
    for (int column = 0; column < COLUMNS; column++) begin
      check(column_late[column] == expect_column_late[column], $sformatf(
            "column %0d late pulse %0b", column, column_late[column]));
    end
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      if (int'(lost_count[pixel]) != lost_model[pixel]) begin
        check(1'b0, $sformatf(
              "pixel %0d lost count %0d, model %0d", pixel, lost_count[pixel], lost_model[pixel]));
      end
    end
    check(hit_count_valid == count_valid[1], "hit count valid");
    if (count_valid[1]) begin
      check(int'(hit_count) == count_value[1] && int'(hit_count_tag) == count_tag[1], $sformatf(
            "hit count %0d tag %0d, model %0d tag %0d",
            hit_count,
            hit_count_tag,
            count_value[1],
            count_tag[1]
            ));
    end

    // ring write
    // The write register's hit is written while its age at this cycle's tag is D to D + L, held
    // while it is younger and dropped once it is older.
    write_hold = 1'b0;
    write_now  = 1'b0;
    write_drop = 1'b0;
    if (write_full) begin
      if (age_of(write_record) < D) write_hold = 1'b1;
      else if (age_of(write_record) > D + write_bound) write_drop = 1'b1;
      else write_now = 1'b1;
    end
    check(write_valid == write_now, $sformatf("write valid %0b, model %0b", write_valid, write_now
          ));
    write_seen = write_valid;
    if (write_valid) begin
      hit_t hit;
      int   age;
      hit = write_codeword.hit;
      age = wrap_tag(tag_now - int'(hit.tag));
      check(write_codeword.code == expected_hit_code(hit), "hit code");
      check(age >= D && (age <= D + late_bound_setting || cycle - bound_change_cycle <= 2),
            $sformatf("write age %0d", age));
      if (key_to_record.exists(hit)) begin
        int record;
        record = key_to_record[hit];
        check(records[record].outcome == PENDING, "hit written once");
        begin
          int start_tag;
          int start_pointer;
          bit start_written;
          int distance;
          // The entry of this strobe cycle is written with the pointer before this cycle's write.
          start_tag = wrap_tag(records[record].tag + D);
          if (phase0 && start_tag == tag_now) begin
            start_written = 1'b1;
            start_pointer = ring_pointer;
          end else begin
            start_written = index_written[start_tag]
                && index_cycle[start_tag] > records[record].capture_cycle;
            start_pointer = index_pointer[start_tag];
          end
          distance = (ring_pointer - start_pointer + 2 * RING_DEPTH) % (2 * RING_DEPTH);
          check(start_written && distance < RING_DEPTH, $sformatf(
                "hit of tag %0d written at %0d, ahead of the index entry of tag %0d",
                records[record].tag,
                ring_pointer,
                start_tag
                ));
        end
        records[record].outcome   = WRITTEN;
        records[record].end_cycle = cycle;
        key_to_record.delete(hit);
        if (records[record].tag == burst_tag) burst_written++;
      end else begin
        check(1'b0, $sformatf("written hit %h was never driven or is written twice", hit));
      end
      if (write_now) begin
        check(hit == record_key(write_record), "written hit is the model's");
      end
    end

    // late reports
    if (late_valid) report_cycles[int'(late_tag)].push_back(cycle);
    if (late_valid && !(check_slot && check_expected)) seen_pending_reports++;
    if (check_slot && check_expected) begin
      check(late_valid && int'(late_tag) == check_tag, $sformatf(
            "late check report %0b tag %0d, model tag %0d (%s)",
            late_valid,
            late_tag,
            check_tag,
            check_source
            ));
    end else if (late_valid) begin
      check(report_allowed.exists(int'(late_tag)
            ) && cycle - report_allowed[int'(late_tag)] < DROP_REPORT_WINDOW, $sformatf(
            "late report of tag %0d with no drop", late_tag));
    end

    // index responses
    check(retire_done == (slot_valid[2] && slot_owner[2] == RETIRE), "retire done");
    check(lookup_done == (slot_valid[2] && slot_owner[2] == LOOKUP), "lookup done");
    if (slot_valid[2]) begin
      index_response_t response;
      index_response_t expected;
      response = (slot_owner[2] == RETIRE) ? retire_response : lookup_response;
      expected = slot_response[2];
      seen_unwritten += expected.unwritten;
      check(response.unwritten == expected.unwritten, $sformatf(
            "index tag %0d unwritten %0b", slot_tag[2], response.unwritten));
      if (!expected.unwritten) begin
        check(response.corrected == expected.corrected && response.error == expected.error,
              $sformatf(
              "index tag %0d flags %0b%0b, model %0b%0b",
              slot_tag[2],
              response.corrected,
              response.error,
              expected.corrected,
              expected.error
              ));
        if (!expected.error) begin
          check(response.pointer == expected.pointer, $sformatf(
                "index tag %0d pointer %0d, model %0d",
                slot_tag[2],
                response.pointer,
                expected.pointer
                ));
        end
        model_index_corrected += expected.corrected;
        seen_corrected += expected.corrected;
        seen_uncorrectable += expected.error;
        model_index_uncorrectable += expected.error;
      end
      if (slot_owner[2] == RETIRE) begin
        retire_served++;
        if (cycle - request_start[RETIRE] > retire_latency_max) begin
          retire_latency_max = cycle - request_start[RETIRE];
        end
        check(cycle - request_start[RETIRE] <= RETIRE_LATENCY_MAX, $sformatf(
              "retire served after %0d cycles", cycle - request_start[RETIRE]));
      end else begin
        lookup_served++;
      end
      request_valid[slot_owner[2]] = 1'b0;
      request_gap[slot_owner[2]]   = (request_mode[slot_owner[2]] == 2) ? 0 : $urandom_range(0, 12);
    end

    // column outputs of this cycle
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      late_now[pixel] = phase0 && latch_valid[pixel] &&
          age_of(latch_record[pixel]) > D + late_bound_setting;
    end
    for (int column = 0; column < COLUMNS; column++) begin
      bit valid_model;
      bus_late[column] = phase0 && bus_valid[column] &&
          age_of(bus_record[column]) > D + late_bound_setting;
      valid_model = bus_valid[column] && !bus_late[column];
      check(column_valid[column] == valid_model, $sformatf(
            "column %0d valid %0b, model %0b", column, column_valid[column], valid_model));
      if (valid_model && column_valid[column]) begin
        record_t record;
        record = records[bus_record[column]];
        check(
            int'(column_hit[column].row) == record.pixel % ROWS
              && column_hit[column].tdc == record.tdc
              && int'(column_hit[column].stamp) == record.tag % STAMPS,
            $sformatf("column %0d hit", column));
      end
      if (column < QUADRANT_COLUMNS) begin
        ready_model[column] = fifo[column].size() < FIFO_DEPTH;
        check(collector_ready[column] == ready_model[column], $sformatf("column %0d ready", column
              ));
      end else begin
        ready_model[column] = other_ready[column];
      end
      transfer[column] = valid_model && ready_model[column];
    end

    // lateness check of quadrant 0, with where the model found the tag
    if (phase0) begin
      check_source = "";
      for (int pixel = 0; pixel < QUADRANT_PIXELS; pixel++) begin
        if (late_now[pixel]) check_source = {check_source, $sformatf(" pixel%0d", pixel)};
      end
      for (int column = 0; column < QUADRANT_COLUMNS; column++) begin
        if (bus_late[column]) check_source = {check_source, $sformatf(" bus%0d", column)};
        for (int entry = 0; entry < fifo[column].size(); entry++) begin
          if (records[fifo[column][entry]].tag == late_tag_now) begin
            check_source = {check_source, $sformatf(" fifo%0d.%0d", column, entry)};
          end
        end
      end
      if (merge_valid && records[merge_record].tag == late_tag_now) begin
        check_source = {check_source, " merge"};
      end
      if (extend_valid && records[extend_record].tag == late_tag_now) begin
        check_source = {check_source, " extend"};
      end
      // a hit in the write register that has just turned late is dropped in this cycle
      if (write_full && records[write_record].tag == late_tag_now) begin
        check_source = {check_source, " write"};
      end
      check_found = (check_source != "");
      // crossings passed over by a lowered late bound may be reported without a check
      if (last_check_bound >= 0) begin
        for (int age = D + late_bound_setting + 2; age <= D + last_check_bound + 1; age++) begin
          report_allowed[wrap_tag(tag_now-age)] = cycle;
          seen_passed_over++;
        end
      end
      last_check_bound = late_bound_setting;
    end

    // collector pipeline
    // A held hit keeps the hit and merge registers and the column FIFOs where they are.
    if (write_drop) begin
      records[write_record].outcome   = LATE_DROP;
      records[write_record].end_cycle = cycle;
      key_to_record.delete(record_key(write_record));
      report_allowed[records[write_record].tag] = cycle;
      model_late_total++;
      if (records[write_record].tag == burst_tag) burst_late++;
    end
    if (!write_hold) begin
      write_full = extend_valid;
      write_record = extend_record;
      extend_valid = merge_valid;
      extend_record = merge_record;
      merge_valid = 1'b0;
      for (int offset = 0; offset < QUADRANT_COLUMNS; offset++) begin
        int column;
        column = (merge_pointer + offset) % QUADRANT_COLUMNS;
        if (!merge_valid && fifo[column].size() != 0) begin
          merge_valid   = 1'b1;
          merge_record  = fifo[column].pop_front();
          merge_pointer = (column + 1) % QUADRANT_COLUMNS;
        end
      end
    end

    // columns
    for (int column = 0; column < COLUMNS; column++) begin
      bit any_late;
      bit bus_free;
      int pick;
      any_late = bus_late[column];
      if (bus_late[column]) begin
        finish_late(bus_record[column]);
        seen_bus_late++;
      end
      for (int row = 0; row < ROWS; row++) begin
        int pixel;
        pixel = column * ROWS + row;
        if (late_now[pixel]) begin
          any_late = 1'b1;
          latch_valid[pixel] = 1'b0;
          finish_late(latch_record[pixel]);
        end
      end
      expect_column_late[column] = any_late;
      if (transfer[column]) begin
        if (column < QUADRANT_COLUMNS) begin
          fifo[column].push_back(bus_record[column]);
        end else begin
          records[bus_record[column]].outcome   = SENT;
          records[bus_record[column]].end_cycle = cycle;
        end
      end
      bus_free = !bus_valid[column] || transfer[column] || bus_late[column];
      if (bus_free) bus_valid[column] = 1'b0;
      pick = -1;
      for (int offset = 0; offset < ROWS; offset++) begin
        int row;
        row = (token[column] + offset) % ROWS;
        if (pick < 0 && latch_valid[column*ROWS+row]) pick = row;
      end
      if (bus_free && pick >= 0) begin
        bus_valid[column] = 1'b1;
        bus_record[column] = latch_record[column*ROWS+pick];
        latch_valid[column*ROWS+pick] = 1'b0;
        token[column] = (pick + 1) % ROWS;
      end
    end

    // front-end sample
    flags = 0;
    if (phase0) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        if (fe_hit[pixel] && !configuration.pixel_mask[pixel]) begin
          record_t record;
          flags++;
          record.pixel = pixel;
          record.tdc = {fe_toa[pixel], fe_tot[pixel], fe_cal[pixel]};
          record.tag = tag_now;
          record.capture_cycle = cycle;
          record.crossing = crossing_count;
          record.end_cycle = -1;
          record.late_bound = late_bound_setting;
          record.bound_stable = 1'b1;
          if (!latch_valid[pixel]) begin
            record.outcome = PENDING;
            records.push_back(record);
            latch_valid[pixel]  = 1'b1;
            latch_record[pixel] = records.size() - 1;
            if (pixel < QUADRANT_PIXELS)
              key_to_record[record_key(records.size()-1)] = records.size() - 1;
          end else begin
            record.outcome   = LOST;
            record.end_cycle = cycle;
            records.push_back(record);
            model_lost_total++;
            if (!lost_clear && lost_model[pixel] < 255) lost_model[pixel]++;
            if (record.tag == burst_tag) burst_lost++;
          end
        end
      end
    end
    if (lost_clear) begin
      seen_lost_clears++;
      for (int pixel = 0; pixel < PIXELS; pixel++) lost_model[pixel] = 0;
    end

    // hit count pipeline
    count_valid[1] = count_valid[0];
    count_value[1] = count_value[0];
    count_tag[1] = count_tag[0];
    count_valid[0] = phase0;
    count_value[0] = flags;
    count_tag[0] = tag_now;

    // lateness check result
    check_slot = phase0;
    check_expected = phase0 && check_found;
    check_tag = late_tag_now;

    // index writes and the read slot
    slot_valid[2] = slot_valid[1];
    slot_owner[2] = slot_owner[1];
    slot_response[2] = slot_response[1];
    slot_tag[2] = slot_tag[1];
    slot_valid[1] = slot_valid[0];
    slot_owner[1] = slot_owner[0];
    slot_response[1] = slot_response[0];
    slot_tag[1] = slot_tag[0];
    slot_valid[0] = 1'b0;
    if (phase0) begin
      index_pointer[tag_now] = ring_pointer;
      index_written[tag_now] = 1'b1;
      index_cycle[tag_now]   = cycle;
      index_flips[tag_now]   = 0;
    end else begin
      bit busy  [2];
      bit ready [2];
      int owner;
      busy = '{0, 0};
      for (int stage = 1; stage < 3; stage++) begin
        if (slot_valid[stage]) busy[slot_owner[stage]] = 1'b1;
      end
      for (int requester = 0; requester < 2; requester++) begin
        ready[requester] = request_valid[requester] && !busy[requester];
      end
      owner = -1;
      if (ready[RETIRE] && (retire_wait == 3 || !ready[LOOKUP])) owner = RETIRE;
      else if (ready[LOOKUP]) owner = LOOKUP;
      retire_wait = (ready[RETIRE] && owner != RETIRE) ? retire_wait + 1 : 0;
      if (owner >= 0) begin
        int tag;
        tag = request_tag[owner];
        slot_valid[0] = 1'b1;
        slot_owner[0] = owner;
        slot_tag[0] = tag;
        slot_response[0].pointer = RING_PTR_W'(index_pointer[tag]);
        slot_response[0].unwritten = !index_written[tag];
        slot_response[0].corrected = index_written[tag] && index_flips[tag] == 1;
        slot_response[0].error = index_written[tag] && index_flips[tag] == 2;
      end
    end
  endtask

  function automatic logic [HIT_W-1:0] record_key(input int record);
    hit_t hit;
    hit.column = COLUMN_W'(records[record].pixel / ROWS);
    hit.row = ROW_W'(records[record].pixel % ROWS);
    {hit.toa, hit.tot, hit.cal} = records[record].tdc;
    hit.tag = TAG_W'(records[record].tag);
    return hit;
  endfunction

  task automatic finish_late(input int record);
    records[record].outcome   = LATE_LATCH;
    records[record].end_cycle = cycle;
    model_late_total++;
    if (records[record].pixel < QUADRANT_PIXELS) key_to_record.delete(record_key(record));
    if (records[record].tag == burst_tag) burst_late++;
  endtask

  // CYCLE
  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      #1;
      cycle++;
      apply_inputs();
      #3;
      evaluate();
    end
  endtask

  // EPOCHS
  task automatic start_epoch();
    epoch_first_record = records.size();
    model_lost_total = 0;
    model_late_total = 0;
    model_tmr_total = 0;
    model_index_corrected = 0;
    model_index_uncorrectable = 0;
    for (int counter = 0; counter < COUNTERS; counter++) dut_steps[counter] = 0;
    epoch_counts_valid = 1'b1;
  endtask

  // Every hit of the epoch has exactly one outcome, late tags were reported in time, and the
  // count steps add up to the model's totals.
  task automatic end_epoch();
    int open;
    int late_unreported;
    hit_count_permille_off();
    run_cycles(DRAIN_CYCLES);
    // The lost- and late-hit steps trail a burst by up to 15 per cycle.
    for (int extra = 0; extra < 100000; extra++) begin
      if (dut_steps[COUNT_LOST_HITS] >= model_lost_total
          && dut_steps[COUNT_LATE_HITS] >= model_late_total)
        break;
      run_cycles(1);
    end
    run_cycles(2);
    open = 0;
    late_unreported = 0;
    for (int index = epoch_first_record; index < records.size(); index++) begin
      record_t record;
      record = records[index];
      if (record.outcome == PENDING) open++;
      if ((record.outcome == LATE_LATCH || record.outcome == LATE_DROP)
          && record.pixel < QUADRANT_PIXELS) begin
        bit found;
        longint deadline;
        if (bound_change_cycle < record.capture_cycle) begin
          longint late_crossing;
          // reported in the cycle after the strobe cycle of the crossing in which it turned late
          late_crossing = record.crossing + longint'(D + record.late_bound + 1);
          deadline = crossing_start.exists(late_crossing) ? crossing_start[late_crossing] + 1 :
              cycle;
        end else begin
          deadline = record.end_cycle + DROP_REPORT_WINDOW;
        end
        found = 1'b0;
        if (report_cycles.exists(record.tag)) begin
          for (int entry = 0; entry < report_cycles[record.tag].size(); entry++) begin
            longint when;
            when = report_cycles[record.tag][entry];
            if (when > record.capture_cycle && when <= deadline) found = 1'b1;
          end
        end
        if (!found) late_unreported++;
      end
    end
    check(open == 0, $sformatf("%0d hits still open after the drain", open));
    check(late_unreported == 0, $sformatf(
          "%0d late hits whose tag was not reported in time", late_unreported));
    if (epoch_counts_valid) begin
      check(dut_steps[COUNT_LOST_HITS] == model_lost_total, $sformatf(
            "lost-hit steps %0d, model %0d", dut_steps[COUNT_LOST_HITS], model_lost_total));
      check(dut_steps[COUNT_LATE_HITS] == model_late_total, $sformatf(
            "late-hit steps %0d, model %0d", dut_steps[COUNT_LATE_HITS], model_late_total));
      check(dut_steps[COUNT_TMR_COLLECTOR] == model_tmr_total, $sformatf(
            "mismatch steps %0d, model %0d", dut_steps[COUNT_TMR_COLLECTOR], model_tmr_total));
      check(dut_steps[COUNT_INDEX_CORRECTED] == model_index_corrected, $sformatf(
            "index corrected steps %0d, model %0d",
            dut_steps[COUNT_INDEX_CORRECTED],
            model_index_corrected
            ));
      check(dut_steps[COUNT_INDEX_UNCORRECTABLE] == model_index_uncorrectable, $sformatf(
            "index uncorrectable steps %0d, model %0d",
            dut_steps[COUNT_INDEX_UNCORRECTABLE],
            model_index_uncorrectable
            ));
    end
    $display("[%s] %0d hits, lost %0d, late %0d, retire %0d, lookups %0d, upsets %0d", scenario,
             records.size() - epoch_first_record, model_lost_total, model_late_total,
             retire_served, lookup_served, model_tmr_total);
  endtask

  task automatic hit_count_permille_off();
    hit_permille_quadrant = 0;
    hit_permille_other = 0;
    tmr_upset_permille = 0;
    sram_upset_permille = 0;
  endtask

  task automatic reset_for(input int count);
    stim_reset = 1'b1;
    run_cycles(count);
    stim_reset = 1'b0;
  endtask

  // SCENARIOS
  task automatic scenario_first_access();
    scenario = "first access after reset";
    start_epoch();
    reset_for(6);
    // hits and requests in the first cycles out of reset
    hit_permille_quadrant = 300;
    hit_permille_other = 100;
    request_mode = '{1, 1};
    run_cycles(1);
    check(crossings_now <= 1, "time base restarted");
    run_cycles(400);
    end_epoch();
  endtask

  task automatic scenario_nominal();
    scenario = "nominal occupancy";
    start_epoch();
    late_bound_setting = 8;
    hit_permille_quadrant = 20;
    hit_permille_other = 20;
    other_ready_permille = 900;
    lost_clear_permille = 2;
    request_mode = '{1, 1};
    for (int pixel = 0; pixel < PIXELS; pixel++)
      configuration.pixel_mask[pixel] = ($urandom_range(0, 49) == 0);
    run_cycles(6000);
    end_epoch();
  endtask

  task automatic scenario_heavy();
    scenario = "heavy occupancy, changing late bound";
    start_epoch();
    hit_permille_quadrant = 250;
    hit_permille_other = 150;
    other_ready_permille = 700;
    lost_clear_permille = 1;
    request_mode = '{1, 2};
    sram_upset_permille = 20;
    for (int block = 0; block < 30; block++) begin
      late_bound_setting = $urandom_range(0, 15);
      run_cycles($urandom_range(60, 400));
    end
    end_epoch();
  endtask

  task automatic scenario_bursts();
    scenario = "quadrant bursts";
    request_mode = '{1, 1};
    lost_clear_permille = 0;
    configuration.pixel_mask = '0;
    foreach (burst_bounds[index]) begin
      int bound;
      bound = burst_bounds[index];
      start_epoch();
      late_bound_setting = bound;
      run_cycles(100);
      burst_next = 1'b1;
      end_epoch();
      check(
          burst_written == ((2 * (bound + 1) < QUADRANT_PIXELS) ? 2 * (bound + 1) : QUADRANT_PIXELS),
          $sformatf("burst at L=%0d: %0d hits on time", bound, burst_written));
      check(burst_written + burst_late == QUADRANT_PIXELS, $sformatf(
            "burst at L=%0d: %0d written, %0d late", bound, burst_written, burst_late));
      $display("[%s] L=%0d: %0d written, %0d late", scenario, bound, burst_written, burst_late);
    end
    // Two crossings in a row on every pixel: each column reads one latch in each of the two
    // cycles between the samples, so two latches per column take the second hit.
    start_epoch();
    late_bound_setting = 15;
    run_cycles(100);
    double_burst_next = 1'b1;
    run_cycles(6);
    end_epoch();
    check(burst_lost == QUADRANT_PIXELS - 2 * QUADRANT_COLUMNS, $sformatf(
          "second burst: %0d hits lost", burst_lost));
  endtask

  task automatic scenario_slot();
    scenario = "index slot arbitration";
    start_epoch();
    late_bound_setting = 8;
    hit_permille_quadrant = 100;
    request_mode = '{2, 2};
    retire_latency_max = 0;
    run_cycles(1600);
    check(retire_latency_max <= RETIRE_LATENCY_MAX, "retire latency bound");
    request_mode = '{1, 2};
    sram_upset_permille = 200;
    run_cycles(3000);
    request_mode = '{2, 0};
    run_cycles(400);
    request_mode = '{1, 1};
    end_epoch();
  endtask

  task automatic scenario_upsets();
    scenario = "triplicated state upsets";
    start_epoch();
    hit_permille_quadrant = 150;
    hit_permille_other = 150;
    other_ready_permille = 700;
    tmr_upset_permille = 150;
    late_bound_setting = 4;
    request_mode = '{2, 2};
    run_cycles(4000);
    end_epoch();
  endtask

  task automatic scenario_reset_in_traffic();
    scenario = "reset in traffic";
    for (int round = 0; round < 6; round++) begin
      start_epoch();
      epoch_counts_valid = 1'b0;
      hit_permille_quadrant = 200;
      hit_permille_other = 200;
      request_mode = '{2, 1};
      late_bound_setting = $urandom_range(0, 15);
      run_cycles($urandom_range(50, 300));
      reset_for($urandom_range(1, 5));
      start_epoch();
      hit_permille_quadrant = 200;
      hit_permille_other = 200;
      run_cycles($urandom_range(50, 300));
      end_epoch();
    end
  endtask

  // Waits for the requester to be free, then asks for one tag.
  task automatic request_index(input int owner, input int tag);
    for (int wait_cycles = 0; request_valid[owner] && wait_cycles < 100; wait_cycles++) begin
      run_cycles(1);
    end
    check(!request_valid[owner], $sformatf("requester %0d free for tag %0d", owner, tag));
    request_valid[owner] = 1'b1;
    request_tag[owner]   = tag;
    request_start[owner] = cycle;
  endtask

  // The last reset cycle is a phase-0 cycle or a phase-1 cycle, with the reset changing at the
  // edge. The entries of the first crossings hold a stale word from before the reset, so a
  // crossing that the index failed to write reads back wrong.
  task automatic scenario_reset_exit();
    scenario = "reset exit in either phase";
    hit_count_permille_off();
    request_mode = '{0, 0};
    edge_reset   = 1'b1;
    for (int last_phase0 = 0; last_phase0 < 2; last_phase0++) begin
      int served_before;
      start_epoch();
      stim_reset = 1'b1;
      run_cycles(6);
      for (int tag = 0; tag <= RESET_EXIT_TAGS; tag++) begin
        u_collector.u_index.u_index.u_model.memory[tag] = '1;
      end
      if (phase0 != last_phase0[0]) run_cycles(1);
      stim_reset = 1'b0;
      run_cycles(1);
      check(rst_n && phase0 == !last_phase0[0], "first cycle out of reset");
      while (crossings_now < RESET_EXIT_TAGS) run_cycles(1);
      served_before = retire_served + lookup_served;
      // crossings 1 to 4 were indexed after reset, crossing 0 was not
      for (int tag = 0; tag <= RESET_EXIT_TAGS; tag++) begin
        request_index(tag % 2 == 0 ? RETIRE : LOOKUP, tag);
      end
      run_cycles(20);
      check(retire_served + lookup_served - served_before == RESET_EXIT_TAGS + 1, $sformatf(
            "%0d of %0d reads of the first crossings served",
            retire_served + lookup_served - served_before,
            RESET_EXIT_TAGS + 1
            ));
      end_epoch();
    end
    edge_reset = 1'b0;
  endtask

  // A strobe error lengthens a crossing to three or four cycles. Hits of a lengthened crossing
  // reach the write register before their crossing is D crossings old and wait there, and a hit
  // that is D + L crossings old in a lengthened crossing is still written in its extra cycles.
  task automatic strobe_case(input int pixels[$], input int bound, input int offset,
                             input int extra, input int written);
    start_epoch();
    late_bound_setting = bound;
    run_cycles(100);
    strobe_case_pixels = pixels;
    strobe_case_offset = offset;
    strobe_case_extra  = extra;
    strobe_case_next   = 1'b1;
    end_epoch();
    strobe_case_crossing = -1;
    check(burst_written == written && burst_written + burst_late == pixels.size(), $sformatf(
          "crossing x + %0d of %0d cycles at L=%0d: %0d written, %0d late, %0d expected written",
          offset,
          2 + extra,
          bound,
          burst_written,
          burst_late,
          written
          ));
    $display("[%s] crossing x + %0d of %0d cycles at L=%0d: %0d written, %0d late", scenario,
             offset, 2 + extra, bound, burst_written, burst_late);
  endtask

  task automatic scenario_strobe_errors();
    scenario = "crossings lengthened by strobe errors";
    request_mode = '{1, 1};
    lost_clear_permille = 0;
    configuration.pixel_mask = '0;
    // an extra strobe after the strobe cycle of x, and a strobe one cycle late
    strobe_case('{3, ROWS + 9}, 8, 0, 2, 2);
    strobe_case('{3, ROWS + 9}, 8, 0, 1, 2);
    // hits that are D + L crossings old in the extra cycles of crossing x + D + L
    strobe_case('{3, ROWS + 9, 2 * ROWS + 1}, 0, D, 1, 3);
    strobe_case('{3, ROWS + 9, 2 * ROWS + 1, 3 * ROWS + 14}, 0, D, 2, 4);
    strobe_case('{3, ROWS + 9, 2 * ROWS + 1, 3 * ROWS + 14}, 0, D + 1, 1, 2);
    start_epoch();
    hit_permille_quadrant = 150;
    hit_permille_other = 100;
    other_ready_permille = 800;
    lengthen_permille = 300;
    request_mode = '{1, 2};
    for (int block = 0; block < 12; block++) begin
      late_bound_setting = $urandom_range(0, 15);
      run_cycles($urandom_range(100, 400));
    end
    end_epoch();
    lengthen_permille = 0;
  endtask

  // MAIN
  initial begin
    void'($urandom(SEED));
    configuration = '0;
    configuration.late_bound = LATE_BOUND_W'(late_bound_setting);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    // The run flags have no reset. Their copies start low, as after a reset pin held low before
    // the first edge, so the column FIFO write enables are known from that edge on.
    u_readout.u_run_flag.run_r = '0;
    u_collector.u_run_flag.run_r = '0;
    timebase = '0;
    fe_hit = '0;
    fe_toa = '0;
    fe_tot = '0;
    fe_cal = '0;
    other_ready = '0;
    lost_clear = 1'b0;
    write_pointer = '0;
    retire_request = 1'b0;
    retire_tag = '0;
    lookup_request = 1'b0;
    lookup_tag = '0;
    request_valid = '{0, 0};
    request_gap = '{0, 0};
    reset_model();

    scenario_first_access();
    scenario_nominal();
    scenario_bursts();
    scenario_heavy();
    scenario_slot();
    scenario_upsets();
    scenario_reset_in_traffic();
    scenario_reset_exit();
    scenario_strobe_errors();

    $display("seen: %0d reports outside a check, %0d passed-over crossings, %0d bus hits late,",
             seen_pending_reports, seen_passed_over, seen_bus_late);
    $display("      %0d unwritten, %0d corrected, %0d uncorrectable index reads, %0d lost clears",
             seen_unwritten, seen_corrected, seen_uncorrectable, seen_lost_clears);
    check(
        seen_pending_reports > 0 && seen_passed_over > 0 && seen_bus_late > 0 && seen_unwritten > 0
          && seen_corrected > 0 && seen_uncorrectable > 0 && seen_lost_clears > 0,
        "every special case was reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
