// The driver and the monitor work at the falling edge and use blocking assignments.
/* verilator lint_off BLKSEQ */
// Integer locals and whole records are used in part.
/* verilator lint_off UNUSEDSIGNAL */
module tb_cam_bank;

  import fv_pkg::*;
  import fv_cluster_pkg::*;

  // the readout chip's package has a hit type of its own
  typedef fv_cluster_pkg::corrected_hit_t corrected_hit_t;

  localparam longint unsigned SEED = 64'h5EED_CA11_0000_0001;
  localparam int HALF_PERIOD = 5;
  localparam int PARITY_COUNT_W = $clog2(MASK_W + 2);
  localparam int ENTRY_W = $bits(cam_entry_t);
  localparam int TIME_MIN = -(1 << (TIME_W - 1));
  localparam int TIME_MAX = (1 << (TIME_W - 1)) - 1;
  localparam int TOT_MAX = (1 << TOT_W) - 1;
  localparam int TOT_SUM_MAX = (1 << TOT_SUM_W) - 1;
  localparam int CUT_MAX = (1 << TIME_CUT_W) - 1;
  localparam int KEYS = COLUMNS * ROWS * (1 << OFFSET_W);  // pixel and offset pairs

  // A loop of n entries ends within 2n + LOOP_OVERHEAD cycles of its start when every record is
  // taken at once.
  localparam int LOOP_OVERHEAD = 6;

  // Bound on one event's cycles from clear to done, backpressure included
  localparam int EVENT_TIMEOUT = 20_000;
  localparam longint CYCLE_LIMIT = 20_000_000;

  // DUT SIGNALS
  logic                         clk;
  logic                         rst_n;
  logic    [    TMR_COPIES-1:0] rst_tmr_n;
  logic                         clear;
  logic                         insert;
  corrected_hit_t                         hit;
  logic    [   CAM_COUNT_W-1:0] count;
  logic                         start;
  logic    [    TIME_CUT_W-1:0] time_cut;
  logic                         record_valid;
  record_t                      record;
  logic    [PARITY_COUNT_W-1:0] record_parity;
  logic                         record_ready;
  logic                         done;
  logic                         claim_error;
  logic                         mismatch;

  fv_cam_bank dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rst_tmr_n    (rst_tmr_n),
      .i_clear        (clear),
      .i_insert       (insert),
      .i_hit          (hit),
      .o_count        (count),
      .i_start        (start),
      .i_time_cut     (time_cut),
      .o_record_valid (record_valid),
      .o_record       (record),
      .o_record_parity(record_parity),
      .i_record_ready (record_ready),
      .o_done         (done),
      .o_claim_error  (claim_error),
      .o_mismatch     (mismatch)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  assign rst_tmr_n = {TMR_COPIES{rst_n}};

  int passed = 0;
  int failed = 0;
  string test_name = "reset";

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s: %s", $time, test_name, what);
    end
  endfunction

  // RANDOM NUMBERS
  longint unsigned random_state = SEED;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int below(input int limit);
    if (limit <= 1) return 0;
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic int between(input int low, input int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  function automatic int clamp_time(input int value);
    if (value < TIME_MIN) return TIME_MIN;
    if (value > TIME_MAX) return TIME_MAX;
    return value;
  endfunction

  // REFERENCE MODEL
  // The model sorts by rank and clusters by the rules of the specification's section Clustering.
  // It works on the sorted entries, so an entry changed in the bank is changed here at the same
  // sorted position and the records follow from the changed contents.
  typedef struct {
    record_t record;
    int      parity_count;
    bit      shared;        // two claimed hits at one mask position
  } expected_t;

  function automatic corrected_hit_t make_hit(input int column, input int row, input int offset,
                                    input int time_ps, input int tot, input bit fallback,
                                    input bit coef_error);
    corrected_hit_t value;
    value.column             = COLUMN_W'(column);
    value.row                = ROW_W'(row);
    value.offset             = OFFSET_W'(offset);
    value.time_ps            = TIME_W'(clamp_time(time_ps));
    value.tot                = TOT_W'(tot);
    value.flags.cal_fallback = fallback;
    value.flags.coef_error   = coef_error;
    return value;
  endfunction

  function automatic cam_entry_t entry_of(input corrected_hit_t value);
    cam_entry_t entry;
    entry.column  = value.column;
    entry.row     = value.row;
    entry.offset  = value.offset;
    entry.time_ps = value.time_ps;
    entry.tot     = value.tot;
    entry.flags   = value.flags;
    entry.parity  = 1'b0;
    entry.parity  = ^entry;
    return entry;
  endfunction

  // hit a is placed ahead of hit b
  function automatic bit ahead(input corrected_hit_t a, input int a_arrival, input corrected_hit_t b,
                               input int b_arrival);
    int a_pixel;
    int b_pixel;
    a_pixel = int'(a.column) * ROWS + int'(a.row);
    b_pixel = int'(b.column) * ROWS + int'(b.row);
    if (a.tot != b.tot) return a.tot > b.tot;
    if (a_pixel != b_pixel) return a_pixel < b_pixel;
    if (a.offset != b.offset) return a.offset < b.offset;
    return a_arrival < b_arrival;
  endfunction

  function automatic void model_sort(input corrected_hit_t hits[$], output cam_entry_t sorted[$]);
    cam_entry_t placed[];
    placed = new[hits.size()];
    foreach (hits[j]) begin
      int rank;
      rank = 0;
      foreach (hits[k]) begin
        if ((k != j) && ahead(hits[k], k, hits[j], j)) rank++;
      end
      placed[rank] = entry_of(hits[j]);
    end
    sorted = {};
    foreach (placed[i]) sorted.push_back(placed[i]);
  endfunction

  function automatic int mask_bit(input int column_step, input int row_step);
    int index;
    index = (column_step + 1) * 3 + (row_step + 1);
    return (index < 4) ? index : index - 1;
  endfunction

  function automatic void model_cluster(input cam_entry_t sorted[$], input int cut,
                                        output expected_t records[$], output bit claims_wrong);
    bit claimed[];
    int tally;
    claimed = new[sorted.size()];
    records = {};
    tally   = 0;
    foreach (sorted[s]) begin
      expected_t  expected;
      cam_entry_t seed;
      int         sum;
      if (claimed[s]) continue;
      seed                    = sorted[s];
      claimed[s]              = 1'b1;
      expected.shared         = 1'b0;
      expected.record         = '0;
      sum                     = int'(seed.tot);
      expected.parity_count   = int'(^seed);
      expected.record.quality = seed.flags.cal_fallback | seed.flags.coef_error | (^seed);
      foreach (sorted[i]) begin
        int column_step;
        int row_step;
        int time_step;
        int position;
        column_step = int'(sorted[i].column) - int'(seed.column);
        row_step = int'(sorted[i].row) - int'(seed.row);
        time_step = int'(sorted[i].time_ps) - int'(seed.time_ps);
        if (claimed[i]) continue;
        if ((column_step < -1) || (column_step > 1) || (row_step < -1) || (row_step > 1)) continue;
        if ((column_step == 0) && (row_step == 0)) continue;
        if (sorted[i].offset != seed.offset) continue;
        if ((time_step > cut) || (-time_step > cut)) continue;
        claimed[i] = 1'b1;
        position   = mask_bit(column_step, row_step);
        if (expected.record.mask[position]) expected.shared = 1'b1;
        expected.record.mask[position] = 1'b1;
        sum += int'(sorted[i].tot);
        expected.parity_count += int'(^sorted[i]);
        expected.record.quality |= sorted[i].flags.cal_fallback | sorted[i].flags.coef_error
            | (^sorted[i]);
      end
      expected.record.marker  = 1'b1;
      expected.record.column  = seed.column;
      expected.record.row     = seed.row;
      expected.record.offset  = seed.offset;
      expected.record.time_ps = seed.time_ps;
      expected.record.tot_sum = TOT_SUM_W'((sum > TOT_SUM_MAX) ? TOT_SUM_MAX : sum);
      tally += 1 + $countones(expected.record.mask);
      records.push_back(expected);
    end
    claims_wrong = (tally != sorted.size());
  endfunction

  // EVENT GENERATION
  typedef struct {
    int column;
    int row;
    int offset;
    int time_ps;
  } centre_t;

  function automatic int pick_cut();
    int choice;
    choice = below(8);
    case (choice)
      0: return 0;
      1: return CUT_MAX;
      2: return TIME_CUT_RESET;
      3: return between(1, 8);
      4: return below(CUT_MAX + 1);
      default: return between(10, 3000);
    endcase
  endfunction

  function automatic int pick_time(input int base, input int cut);
    int choice;
    choice = below(12);
    case (choice)
      0: return base;
      1: return base + cut;
      2: return base - cut;
      3: return base + cut + 1;
      4: return base - cut - 1;
      5: return base + cut - 1;
      6: return base - cut + 1;
      7: return TIME_MIN;
      8: return TIME_MAX;
      9: return base + between(-2 * cut - 2, 2 * cut + 2);
      default: return base + between(-cut, cut);
    endcase
  endfunction

  function automatic int pick_tot();
    int choice;
    choice = below(10);
    case (choice)
      0: return TOT_MAX;
      1, 2: return 7;  // ties
      3: return 200;
      4: return below(4);
      default: return below(TOT_MAX + 1);
    endcase
  endfunction

  // Events of hits around a few centres, each pixel and offset once
  function automatic void make_event(input int hits_wanted, input int cut, output corrected_hit_t hits[$]);
    bit      used         [KEYS];
    centre_t centres      [   $];
    int      centre_count;
    int      attempts;
    int      choice;
    hits = {};
    centre_count = between(1, 1 + hits_wanted / 4);
    for (int c = 0; c < centre_count; c++) begin
      centre_t centre;
      centre.column = below(COLUMNS);
      centre.row = below(ROWS);
      centre.offset = below(1 << OFFSET_W);
      choice = below(6);
      case (choice)
        0: centre.time_ps = TIME_MIN + below(cut + 2);
        1: centre.time_ps = TIME_MAX - below(cut + 2);
        default: centre.time_ps = between(TIME_MIN, TIME_MAX);
      endcase
      centres.push_back(centre);
    end
    attempts = 0;
    while ((hits.size() < hits_wanted) && (attempts < 50 * CAM_ENTRIES)) begin
      int column;
      int row;
      int offset;
      int time_ps;
      int key;
      attempts++;
      if (chance(85)) begin
        centre_t centre;
        centre = centres[below(centres.size())];
        column = centre.column + between(-1, 1);
        row = centre.row + between(-1, 1);
        offset = centre.offset;
        if (chance(10)) offset = centre.offset + between(-1, 1);
        time_ps = pick_time(centre.time_ps, cut);
      end else begin
        column = below(COLUMNS);
        row = below(ROWS);
        offset = below(1 << OFFSET_W);
        time_ps = between(TIME_MIN, TIME_MAX);
      end
      if ((column < 0) || (column >= COLUMNS) || (row < 0) || (row >= ROWS)) continue;
      if ((offset < 0) || (offset >= (1 << OFFSET_W))) continue;
      key = (column * ROWS + row) * (1 << OFFSET_W) + offset;
      if (used[key]) continue;
      used[key] = 1'b1;
      hits.push_back(make_hit(column, row, offset, time_ps, pick_tot(), chance(8), chance(8)));
    end
  endfunction

  // DRIVER AND MONITOR
  typedef enum int {
    UPSET_NONE,
    UPSET_ENTRY,       // one bit of an occupied entry, before the loop
    UPSET_COPY,        // one copy of a triplicated register, during the loop
    UPSET_PAST_COUNT,  // entries at and past the count, before and during the loop
    UPSET_RESET        // reset in the middle of the loop
  } upset_e;

  typedef struct {
    int     gap_percent;       // idle cycles between inserts
    int     stall_percent;     // cycles with record_ready low
    bit     clear_with_first;  // clear in the cycle of the first insert
    bit     repeats;           // the event repeats a pixel and offset
    upset_e upset;
  } drive_t;

  localparam drive_t DRIVE_PLAIN = '{
      gap_percent: 0,
      stall_percent: 0,
      clear_with_first: 1'b0,
      repeats: 1'b0,
      upset: UPSET_NONE
  };

  int records_seen = 0;
  int loop_cycles_seen = 0;

  task automatic idle_inputs();
    clear = 1'b0;
    insert = 1'b0;
    start = 1'b0;
    hit = '0;
  endtask

  task automatic load_event(input corrected_hit_t hits[$], input drive_t drive);
    @(negedge clk);
    idle_inputs();
    if (!drive.clear_with_first || (hits.size() == 0)) begin
      clear = 1'b1;
      @(negedge clk);
      idle_inputs();
    end else begin
      clear = 1'b1;
    end
    foreach (hits[j]) begin
      int gap;
      gap = below(100) < drive.gap_percent ? between(1, 6) : 0;
      repeat (gap) begin
        @(negedge clk);
        idle_inputs();
      end
      insert = 1'b1;
      hit = hits[j];
      @(negedge clk);
      idle_inputs();
    end
    check(count == CAM_COUNT_W'(hits.size()), $sformatf(
          "load count %0d, expected %0d", count, hits.size()));
    check(!done && !record_valid, "bank idle after loading");
  endtask

  function automatic string record_text(input record_t value, input int parity_count);
    string text;
    text = $sformatf("c%0d r%0d o%0d mask %b", value.column, value.row, value.offset, value.mask);
    return $sformatf(
        "%s t %0d tot %0d q%0d parity %0d",
        text,
        value.time_ps,
        value.tot_sum,
        value.quality,
        parity_count
    );
  endfunction

  // Flip one copy of one bit of a triplicated register
  task automatic upset_copy();
    int copy;
    int choice;
    copy   = below(TMR_COPIES);
    choice = below(3);
    case (choice)
      0: begin
        int index;
        index = below(CAM_ENTRIES);
        dut.u_claimed.copy_r[copy][index] = ~dut.u_claimed.copy_r[copy][index];
      end
      1: begin
        int index;
        index = below(CAM_COUNT_W);
        dut.u_count.copy_r[copy][index] = ~dut.u_count.copy_r[copy][index];
      end
      default: begin
        int index;
        index = below($bits(dut.control_r));
        dut.u_control.copy_r[copy][index] = ~dut.u_control.copy_r[copy][index];
      end
    endcase
    #1;
    check(mismatch, "mismatch flag on a copy upset");
  endtask

  task automatic scramble_past_count(input int entries);
    for (int i = entries; i < CAM_ENTRIES; i++) begin
      longint unsigned value;
      value = next_random();
      if (value[63]) dut.cam_entry_r[i] = value[ENTRY_W-1:0];
    end
  endtask

  // Runs one event and compares its records with the model. Returns without a check of the
  // records when the loop was cut by a reset.
  task automatic run_event(input corrected_hit_t hits[$], input int cut, input drive_t drive);
    cam_entry_t sorted               [$];
    expected_t  expected             [$];
    bit         expected_claim_error;
    bit         any_shared;
    bit         any_quality;
    int         flipped;
    int         received;
    int         parity_total;
    int         cycles;
    int         upset_cycle;
    int         reset_cycle;

    model_sort(hits, sorted);
    load_event(hits, drive);

    // upsets before the loop
    flipped = -1;
    if ((drive.upset == UPSET_ENTRY) && (hits.size() > 0)) begin
      int bit_index;
      flipped = below(hits.size());
      bit_index = below(ENTRY_W);
      sorted[flipped][bit_index] = ~sorted[flipped][bit_index];
      dut.cam_entry_r[flipped][bit_index] = ~dut.cam_entry_r[flipped][bit_index];
    end
    if (drive.upset == UPSET_PAST_COUNT) scramble_past_count(hits.size());

    model_cluster(sorted, cut, expected, expected_claim_error);
    any_shared = 1'b0;
    foreach (expected[r]) any_shared |= expected[r].shared;

    // loop
    start = 1'b1;
    time_cut = TIME_CUT_W'(cut);
    @(negedge clk);
    idle_inputs();
    time_cut = TIME_CUT_W'(below(CUT_MAX + 1));  // held by the bank

    received = 0;
    parity_total = 0;
    any_quality = 1'b0;
    cycles = 1;
    upset_cycle = below(2 * hits.size() + 4);
    reset_cycle = below(2 * hits.size() + 4);
    while (!done) begin
      record_ready = !chance(drive.stall_percent);
      if ((drive.upset == UPSET_COPY) && (cycles == upset_cycle)) upset_copy();
      if ((drive.upset == UPSET_PAST_COUNT) && (cycles == upset_cycle)) begin
        scramble_past_count(hits.size());
      end
      if ((drive.upset == UPSET_RESET) && (cycles == reset_cycle)) begin
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        check((count == '0) && !record_valid && !done && !mismatch, "idle after reset");
        record_ready = 1'b1;
        return;
      end
      #1;
      if (record_valid && record_ready) begin
        string got_text;
        got_text = record_text(record, int'(record_parity));
        if (received >= expected.size()) begin
          check(1'b0, $sformatf(
                "record %0d beyond the %0d expected: %s", received, expected.size(), got_text));
        end else begin
          expected_t want;
          record_t   got;
          int        got_parity;
          string     want_text;
          want = expected[received];
          want_text = record_text(want.record, want.parity_count);
          got = record;
          got_parity = int'(record_parity);
          if (want.shared) begin
            // the sum and parity count of a shared position are not defined
            got.tot_sum = want.record.tot_sum;
            got_parity  = want.parity_count;
          end
          check((got == want.record) && (got_parity == want.parity_count), $sformatf(
                "record %0d: got %s, expected %s", received, got_text, want_text));
        end
        parity_total += int'(record_parity);
        any_quality |= record.quality;
        received++;
      end
      @(negedge clk);
      cycles++;
      if (cycles > EVENT_TIMEOUT) begin
        $display("FAIL %s: no done after %0d cycles", test_name, cycles);
        $fatal(1, "event timeout");
      end
    end
    record_ready = 1'b1;

    check(received == expected.size(), $sformatf(
          "%0d records, expected %0d", received, expected.size()));
    check(claim_error == expected_claim_error, $sformatf(
          "claim error %0b, expected %0b", claim_error, expected_claim_error));
    if (drive.upset == UPSET_ENTRY && flipped >= 0) begin
      check(any_quality, "a record carries the flipped entry's quality bit");
      if (!any_shared) check(parity_total == 1, $sformatf("parity count %0d", parity_total));
    end
    if ((drive.upset != UPSET_ENTRY) && !drive.repeats) begin
      check(!any_shared, "model saw no shared position");
    end

    // the result holds until the next clear or start
    repeat (2) @(negedge clk);
    check(done && !record_valid && (claim_error == expected_claim_error), "done held");
    records_seen += received;
    if (drive.stall_percent == 0) begin
      loop_cycles_seen += cycles;
      check(cycles <= 2 * hits.size() + LOOP_OVERHEAD, $sformatf(
            "loop of %0d entries took %0d cycles", hits.size(), cycles));
    end
  endtask

  // DIRECTED EVENTS
  task automatic test_empty();
    corrected_hit_t hits[$];
    test_name = "empty event";
    hits = {};
    run_event(hits, TIME_CUT_RESET, DRIVE_PLAIN);
  endtask

  // Clusters across the quadrant boundary, and hits at the edges that must not wrap
  task automatic test_boundaries();
    corrected_hit_t hits[$];
    test_name = "column and row boundaries";
    hits = {};
    hits.push_back(make_hit(3, 7, 2, 100, 300, 0, 0));
    hits.push_back(make_hit(4, 7, 2, 120, 200, 0, 0));
    hits.push_back(make_hit(4, 8, 2, 90, 150, 0, 0));
    hits.push_back(make_hit(4, 6, 2, 350, 150, 0, 0));  // exactly at the cut
    hits.push_back(make_hit(2, 6, 2, 351, 150, 0, 0));  // one past the cut
    hits.push_back(make_hit(5, 7, 2, 100, 150, 0, 0));  // two columns away
    hits.push_back(make_hit(0, 0, 5, 0, 100, 0, 0));
    hits.push_back(make_hit(15, 0, 5, 0, 90, 0, 0));
    hits.push_back(make_hit(0, 15, 5, 0, 80, 0, 0));
    hits.push_back(make_hit(15, 15, 5, 0, 70, 0, 0));
    hits.push_back(make_hit(1, 15, 5, 0, 60, 0, 0));
    hits.push_back(make_hit(14, 0, 5, 0, 60, 0, 0));
    hits.push_back(make_hit(15, 14, 5, 0, 65, 1, 0));
    run_event(hits, TIME_CUT_RESET, DRIVE_PLAIN);
  endtask

  // Every record of this event is known in advance, so the model is checked as well.
  task automatic test_known_records();
    corrected_hit_t       hits    [$];
    record_t    want    [$];
    record_t    value;
    cam_entry_t sorted  [$];
    expected_t  expected[$];
    bit         error;
    test_name = "known records";
    hits = {};
    hits.push_back(make_hit(3, 4, 1, -20, 10, 0, 0));
    hits.push_back(make_hit(4, 5, 1, 0, 50, 0, 0));
    hits.push_back(make_hit(4, 5, 2, 5, 50, 0, 0));  // same pixel, next crossing
    hits.push_back(make_hit(5, 4, 1, 30, 20, 0, 1));
    hits.push_back(make_hit(4, 4, 1, 31, 20, 0, 0));  // past the cut of 30
    model_sort(hits, sorted);
    model_cluster(sorted, 30, expected, error);
    value = '0;
    value.marker = 1'b1;
    value.column = 4;
    value.row = 5;
    value.offset = 1;
    value.mask = 8'b0010_0001;  // (3, 4) and (5, 4)
    value.time_ps = 0;
    value.tot_sum = 80;
    value.quality = 1'b1;
    want.push_back(value);
    value.offset = 2;
    value.mask = '0;
    value.time_ps = 5;
    value.tot_sum = 50;
    value.quality = 1'b0;
    want.push_back(value);
    value.row = 4;
    value.offset = 1;
    value.time_ps = 31;
    value.tot_sum = 20;
    want.push_back(value);
    check(expected.size() == want.size(), "model record count");
    foreach (want[r]) begin
      if (r < expected.size()) begin
        check(expected[r].record == want[r], $sformatf(
              "model record %0d: %s", r, record_text(expected[r].record, expected[r].parity_count)
              ));
      end
    end
    check(!error, "model claim check");
    run_event(hits, 30, DRIVE_PLAIN);
  endtask

  task automatic test_two_crossings();
    corrected_hit_t hits[$];
    test_name = "one pixel in two crossings";
    hits = {};
    hits.push_back(make_hit(8, 8, 3, 10, 40, 0, 0));
    hits.push_back(make_hit(8, 8, 4, 10, 40, 0, 0));
    hits.push_back(make_hit(8, 9, 4, 10, 30, 0, 0));
    hits.push_back(make_hit(8, 9, 3, 10, 30, 0, 0));
    hits.push_back(make_hit(9, 9, 5, 10, 80, 0, 0));
    run_event(hits, 0, DRIVE_PLAIN);
  endtask

  // Nine hits of the highest TOT in one square
  task automatic test_saturation();
    corrected_hit_t hits[$];
    test_name = "TOT sum saturation";
    hits = {};
    for (int column = 6; column <= 8; column++) begin
      for (int row = 0; row <= 2; row++) begin
        hits.push_back(make_hit(column, row, 0, TIME_MIN, TOT_MAX, 0, 0));
      end
    end
    run_event(hits, 0, DRIVE_PLAIN);
  endtask

  // Repeated pixel and offset: a repeat of the seed seeds a record of its own, and a repeated
  // neighbour fills one mask bit with two hits, which the claim check reports.
  task automatic test_repeats();
    corrected_hit_t   hits  [$];
    drive_t drive;
    drive = DRIVE_PLAIN;
    drive.repeats = 1'b1;
    test_name = "repeated seed";
    hits = {};
    hits.push_back(make_hit(2, 2, 0, 0, 100, 0, 0));
    hits.push_back(make_hit(2, 2, 0, 3, 100, 0, 0));
    hits.push_back(make_hit(2, 3, 0, 0, 50, 0, 0));
    run_event(hits, 10, drive);
    check(!claim_error, "no claim error for a repeated seed");

    test_name = "repeated neighbour";
    hits = {};
    hits.push_back(make_hit(2, 2, 0, 0, 100, 0, 0));
    hits.push_back(make_hit(2, 3, 0, 0, 50, 0, 0));
    hits.push_back(make_hit(2, 3, 0, 0, 50, 0, 0));
    run_event(hits, 10, drive);
    check(claim_error, "claim error for a repeated neighbour");
  endtask

  // 128 hits each alone, for the loop rate, then 128 in dense clusters
  task automatic test_full();
    corrected_hit_t   hits  [$];
    drive_t drive;
    test_name = "128 single hits";
    hits = {};
    for (int j = 0; j < CAM_ENTRIES; j++) begin
      hits.push_back(make_hit(j % COLUMNS, j / COLUMNS * 2, j % 3, j, below(TOT_MAX + 1), 0, 0));
    end
    loop_cycles_seen = 0;
    records_seen = 0;
    run_event(hits, CUT_MAX, DRIVE_PLAIN);
    $display("loop rate: %0d records in %0d cycles, %0d.%02d cycles per record", records_seen,
             loop_cycles_seen, loop_cycles_seen / records_seen,
             (loop_cycles_seen * 100 / records_seen) % 100);

    test_name = "128 clustered hits";
    make_event(CAM_ENTRIES, 500, hits);
    check(hits.size() == CAM_ENTRIES, "generator filled the bank");
    drive = DRIVE_PLAIN;
    drive.stall_percent = 30;
    run_event(hits, 500, drive);
  endtask

  task automatic test_clear_with_insert();
    corrected_hit_t   hits  [$];
    drive_t drive;
    test_name = "clear with the first insert";
    make_event(20, 100, hits);
    run_event(hits, 100, DRIVE_PLAIN);
    drive = DRIVE_PLAIN;
    drive.clear_with_first = 1'b1;
    make_event(12, 100, hits);
    run_event(hits, 100, drive);
  endtask

  // A clear stops a loop and drops the record on offer.
  task automatic test_clear_in_loop();
    corrected_hit_t hits[$];
    test_name = "clear in the loop";
    make_event(40, 200, hits);
    load_event(hits, DRIVE_PLAIN);
    start = 1'b1;
    time_cut = 16'd200;
    record_ready = 1'b0;
    @(negedge clk);
    idle_inputs();
    repeat (6) @(negedge clk);
    check(record_valid, "record on offer");
    clear = 1'b1;
    @(negedge clk);
    idle_inputs();
    check(!record_valid && !done && (count == '0), "clear empties the bank");
    repeat (6) @(negedge clk);
    check(!record_valid && !done, "bank stays idle");
    record_ready = 1'b1;
  endtask

  // RANDOM EVENTS
  task automatic test_random(input int events, input upset_e upset);
    for (int e = 0; e < events; e++) begin
      corrected_hit_t   hits   [$];
      drive_t drive;
      int     cut;
      int     size;
      int     choice;
      test_name = $sformatf("random %s %0d", upset.name(), e);
      cut = pick_cut();
      choice = below(6);
      case (choice)
        0: size = below(4);
        1: size = CAM_ENTRIES - below(4);
        default: size = below(CAM_ENTRIES + 1);
      endcase
      make_event(size, cut, hits);
      drive.gap_percent = chance(50) ? 0 : below(60);
      drive.stall_percent = chance(30) ? 0 : below(80);
      drive.clear_with_first = chance(20);
      drive.repeats = 1'b0;
      drive.upset = upset;
      run_event(hits, cut, drive);
    end
  endtask

  // Reset cuts a loop, and the next event is loaded at once.
  task automatic test_reset_in_loop(input int events);
    for (int e = 0; e < events; e++) begin
      corrected_hit_t   hits  [$];
      drive_t drive;
      test_name = $sformatf("reset in loop %0d", e);
      make_event(between(8, CAM_ENTRIES), 300, hits);
      drive = DRIVE_PLAIN;
      drive.stall_percent = below(50);
      drive.upset = UPSET_RESET;
      run_event(hits, 300, drive);
      test_name = $sformatf("event after reset %0d", e);
      make_event(between(1, 60), 300, hits);
      drive.upset = UPSET_NONE;
      run_event(hits, 300, drive);
    end
  endtask

  // MAIN
  int random_events;
  longint unsigned seed_argument;

  initial begin
    if ($value$plusargs("seed=%d", seed_argument)) random_state = SEED ^ seed_argument;
    if (!$value$plusargs("events=%d", random_events)) random_events = 120;
    idle_inputs();
    time_cut = '0;
    record_ready = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check((count == '0) && !record_valid && !done && !mismatch, "idle out of reset");

    test_empty();
    test_boundaries();
    test_known_records();
    test_two_crossings();
    test_saturation();
    test_repeats();
    test_full();
    test_clear_with_insert();
    test_clear_in_loop();
    test_random(random_events, UPSET_NONE);
    test_random(random_events / 3, UPSET_ENTRY);
    test_random(random_events / 4, UPSET_COPY);
    test_random(random_events / 6, UPSET_PAST_COUNT);
    test_reset_in_loop(random_events / 10 + 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cam_bank failed");
    $display("PASS tb_cam_bank");
    $finish;
  end

  // WATCHDOG
  initial begin
    for (longint cycle = 0; cycle < CYCLE_LIMIT; cycle++) @(posedge clk);
    $display("watchdog: no end after %0d cycles in %s", CYCLE_LIMIT, test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
