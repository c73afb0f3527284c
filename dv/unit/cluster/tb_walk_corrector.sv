`ifndef COEF_MEMORY
`define COEF_MEMORY u_table.u_sram.u_model.memory
`endif
`ifndef COEF_PORT
`define COEF_PORT u_table.u_sram.u_model
`endif

module tb_walk_corrector;

  timeunit 1ns; timeprecision 10ps;

  import fv_pkg::*;
  import fv_cluster_pkg::*;

  import "DPI-C" function int tb_walk_bin_width(
    input int cal,
    input int cal_min,
    input int cal_max,
    input int bin_default
  );
  import "DPI-C" function int tb_walk_corrected_time(
    input int toa,
    input int tot,
    input int bin,
    input int c0,
    input int c1,
    input int c2,
    input int correct
  );

  localparam real CLOCK_PERIOD = 12.5;
  localparam longint CYCLE_LIMIT = 400_000;
  localparam longint unsigned SEED = 64'h2545_F491_4F6C_DD1D;
  localparam int SETTLE_CYCLES = COEF_ACCESS_CYCLES + 4;
  localparam int DRAIN_CYCLES = 128;
  localparam int RANDOM_EVENTS = 60;
  localparam int MAX_RANDOM_HITS = 40;
  localparam int CAL_CODES = 1 << CAL_W;
  localparam int FALLBACK_BIT = 16;
  localparam int RACE_DELAYS = 41;
  localparam int RACE_LEAD = 20;  // scrubber steps from the trigger word to the flipped word
  localparam int RACE_CHECK_CYCLES = 2100;
  localparam int RACE_HITS = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  logic rst_n;
  logic [2:0] rst_tmr_n;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic item_valid;
  raw_item_t item;
  cluster_config_t live_config;
  logic coef_read;
  logic [COEF_ADDR_W-1:0] coef_address;
  logic [COEF_DATA_W-1:0] coef_data;
  logic coef_error;
  logic out_valid;
  item_t out_item;
  coef_request_t request;
  coef_response_t response;
  logic count_single;
  logic count_double;
  logic table_mismatch;
  logic corrector_mismatch;

  fv_walk_corrector u_corrector (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rst_tmr_n   (rst_tmr_n),
      .i_item_valid  (item_valid),
      .i_item        (item),
      .i_config      (live_config),
      .o_coef_read   (coef_read),
      .o_coef_address(coef_address),
      .i_coef_data   (coef_data),
      .i_coef_error  (coef_error),
      .o_item_valid  (out_valid),
      .o_item        (out_item),
      .o_mismatch    (corrector_mismatch)
  );

  fv_coefficient_table u_table (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rst_tmr_n   (rst_tmr_n),
      .i_read        (coef_read),
      .i_read_address(coef_address),
      .o_read_data   (coef_data),
      .o_read_error  (coef_error),
      .i_request     (request),
      .o_response    (response),
      .o_count_single(count_single),
      .o_count_double(count_double),
      .o_mismatch    (table_mismatch)
  );

  // CHECKS
  int passed = 0;
  int failed = 0;
  string test_name = "reset";

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // xorshift64, the same sequence in every simulator
  longint unsigned state = SEED;

  function automatic longint unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic logic [127:0] random_bits();
    return {next_random(), next_random()};
  endfunction

  // REFERENCE
  // Coefficient words as committed, the settings of the open event and the pending output.
  logic [COEF_DATA_W-1:0] table_model[COEF_DEPTH];
  logic event_correct;
  item_t expected_items[$];
  longint expected_cycles[$];
  longint latency = -1;
  int hits_checked = 0;
  int coef_errors_seen = 0;
  int fallbacks_seen = 0;

  function automatic int coefficient(input logic [COEF_DATA_W-1:0] word, input int index);
    logic signed [COEF_W-1:0] value;
    value = word[index*COEF_W+:COEF_W];
    return int'(value);
  endfunction

  function automatic item_t corrected_item(input raw_hit_t raw, input bit correct,
                                           input bit word_bad);
    item_t want;
    int bin_and_flag;
    int bin;
    int time_ps;
    logic [COEF_DATA_W-1:0] word;

    bin_and_flag = tb_walk_bin_width(int'(raw.cal), int'(live_config.cal_min),
                                     int'(live_config.cal_max), int'(live_config.bin_default));
    bin = bin_and_flag & 'hFFFF;
    word = table_model[{raw.column, raw.row}];
    time_ps = tb_walk_corrected_time(int'(raw.toa), int'(raw.tot), bin, coefficient(word, 0),
                                     coefficient(word, 1), coefficient(word, 2),
                                     int'(correct && !word_bad));

    want = '0;
    want.kind = ITEM_HIT;
    want.payload.hit.hit.column = raw.column;
    want.payload.hit.hit.row = raw.row;
    want.payload.hit.hit.offset = raw.offset;
    want.payload.hit.hit.tot = raw.tot;
    want.payload.hit.hit.time_ps = TIME_W'(time_ps);
    want.payload.hit.hit.flags.cal_fallback = bin_and_flag[FALLBACK_BIT];
    want.payload.hit.hit.flags.coef_error = correct && word_bad;
    return want;
  endfunction

  // OUTPUT MONITOR
  bit checking = 1'b0;

  task automatic check_output();
    item_t want;
    longint sent;
    fv_cluster_pkg::corrected_hit_t got_hit;
    fv_cluster_pkg::corrected_hit_t want_hit;

    if (expected_items.size() == 0) begin
      check(1'b0, $sformatf("item of kind %0d with none expected", out_item.kind));
      return;
    end
    want = expected_items.pop_front();
    sent = expected_cycles.pop_front();

    if (latency < 0) latency = cycle - sent;
    check(cycle - sent == latency, $sformatf("latency %0d, first item %0d", cycle - sent, latency));
    check(out_item.kind == want.kind, $sformatf("kind %0d, want %0d", out_item.kind, want.kind));

    case (want.kind)
      ITEM_HIT: begin
        got_hit = out_item.payload.hit.hit;
        want_hit = want.payload.hit.hit;
        hits_checked++;
        if (want_hit.flags.coef_error) coef_errors_seen++;
        if (want_hit.flags.cal_fallback) fallbacks_seen++;
        check(!$isunknown(got_hit), "hit fields known");
        check(got_hit.column == want_hit.column && got_hit.row == want_hit.row &&
                  got_hit.offset == want_hit.offset && got_hit.tot == want_hit.tot,
              $sformatf("hit copied fields %h, want %h", got_hit, want_hit));
        check(got_hit.time_ps == want_hit.time_ps,
              $sformatf("time %0d, want %0d (pixel %0d, hit %h)", got_hit.time_ps,
                        want_hit.time_ps, {want_hit.column, want_hit.row}, want_hit));
        check(got_hit.flags == want_hit.flags,
              $sformatf("flags %b, want %b (time %0d)", got_hit.flags, want_hit.flags,
                        want_hit.time_ps));
      end
      ITEM_START: begin
        check(out_item.payload.start == want.payload.start,
              $sformatf("start %h, want %h", out_item.payload.start, want.payload.start));
      end
      ITEM_END: begin
        check(out_item.payload.finish.finish == want.payload.finish.finish,
              $sformatf("end %h, want %h", out_item.payload.finish.finish,
                        want.payload.finish.finish));
      end
      default: begin
      end
    endcase
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check(!$isunknown(out_valid), "output valid known");
      check(!$isunknown(coef_read), "coefficient read known");
      if (out_valid === 1'b1) check_output();
    end
  end

  // Scrubber counts
  int singles_counted = 0;
  int doubles_counted = 0;
  always @(posedge clk) begin
    if (rst_n && count_single === 1'b1) singles_counted <= singles_counted + 1;
    if (rst_n && count_double === 1'b1) doubles_counted <= doubles_counted + 1;
  end

  // STIMULUS
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Items are driven from one falling edge to the next, so calls follow each other without gaps.
  task automatic send(input raw_item_t raw, input item_t want);
    item = raw;
    item_valid = 1'b1;
    expected_items.push_back(want);
    expected_cycles.push_back(cycle);
    @(negedge clk);
    item_valid = 1'b0;
    item = '0;
  endtask

  task automatic send_start(input bit correct);
    logic [127:0] bits;
    raw_item_t raw;
    item_t want;
    raw = '0;
    raw.kind = ITEM_START;
    bits = random_bits();
    raw.payload.start.header = bits[$bits(header_t)-1:0];
    raw.payload.start.settings.singles = next_random() % 2 == 0;
    raw.payload.start.settings.correct = correct;
    raw.payload.start.settings.time_cut = TIME_CUT_W'(next_random());
    want = '0;
    want.kind = ITEM_START;
    want.payload.start = raw.payload.start;
    event_correct = correct;
    send(raw, want);
  endtask

  task automatic send_end();
    logic [127:0] bits;
    raw_item_t raw;
    item_t want;
    raw = '0;
    raw.kind = ITEM_END;
    bits = random_bits();
    raw.payload.finish.finish = bits[$bits(end_t)-1:0];
    want = '0;
    want.kind = ITEM_END;
    want.payload.finish.finish = raw.payload.finish.finish;
    send(raw, want);
  endtask

  task automatic send_discard();
    raw_item_t raw;
    item_t want;
    raw = '0;
    raw.kind = ITEM_DISCARD;
    want = '0;
    want.kind = ITEM_DISCARD;
    send(raw, want);
  endtask

  // A hit, then two to four idle cycles so that hits stay three cycles apart.
  task automatic send_hit(input raw_hit_t hit, input bit word_bad = 1'b0);
    raw_item_t raw;
    raw = '0;
    raw.kind = ITEM_HIT;
    raw.payload.hit.hit = hit;
    send(raw, corrected_item(hit, event_correct, word_bad));
    idle(2 + random_below(3));
  endtask

  function automatic raw_hit_t random_hit();
    logic [127:0] bits;
    bits = random_bits();
    return bits[$bits(raw_hit_t)-1:0];
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while (expected_items.size() != 0 && waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(expected_items.size() == 0,
          $sformatf("%0d items still expected after %0d cycles", expected_items.size(), waited));
    expected_items.delete();
    expected_cycles.delete();
    idle(4);
  endtask

  task automatic set_config(input int cal_min, input int cal_max, input int bin_default);
    live_config.cal_min = CAL_W'(cal_min);
    live_config.cal_max = CAL_W'(cal_max);
    live_config.bin_default = BIN_W'(bin_default);
  endtask

  task automatic commit(input int address, input logic [COEF_DATA_W-1:0] data);
    request = '0;
    request.commit = 1'b1;
    request.address = COEF_ADDR_W'(address);
    request.data = data;
    @(negedge clk);
    request = '0;
    table_model[address] = data;
    idle(SETTLE_CYCLES);
  endtask

  task automatic load_and_check(input int address, input logic [COEF_DATA_W-1:0] want,
                                input string what);
    request = '0;
    request.load = 1'b1;
    request.address = COEF_ADDR_W'(address);
    @(negedge clk);
    request = '0;
    idle(SETTLE_CYCLES);
    check(response.valid === 1'b1 && response.data === want,
          $sformatf("%s: load of %0d gave valid %b data %h, want %h", what, address,
                    response.valid, response.data, want));
  endtask

  function automatic logic [COEF_DATA_W-1:0] random_word();
    logic [COEF_DATA_W-1:0] word;
    int unsigned shape;
    word  = COEF_DATA_W'(next_random());
    shape = random_below(8);
    // a quarter of the words carry extreme coefficients
    if (shape == 0) word = {3{16'sh8000}};
    if (shape == 1) word = {3{16'sh7FFF}};
    if (shape == 2) word[COEF_W-1:0] = 16'sh8000;
    if (shape == 3) word[2*COEF_W-1:COEF_W] = 16'sh7FFF;
    return word;
  endfunction

  task automatic apply_reset();
    checking = 1'b0;
    item_valid = 1'b0;
    item = '0;
    request = '0;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    idle(5);
    rst_n = 1'b1;
    rst_tmr_n = '1;
    expected_items.delete();
    expected_cycles.delete();
    foreach (table_model[address]) table_model[address] = '0;
    checking = 1'b1;
  endtask

  // TESTS
  // Hits during the clear after reset see zero coefficients, even where the SRAM still holds
  // the words of before the reset.
  task automatic test_during_clear(input int hits);
    test_name = "during clear";
    send_start(1'b1);
    for (int k = 0; k < hits; k++) send_hit(random_hit());
    send_end();
    drain();
  endtask

  task automatic test_commit_all();
    test_name = "commit";
    for (int address = 0; address < COEF_DEPTH; address++) commit(address, random_word());
    for (int k = 0; k < 8; k++) begin
      int address;
      address = random_below(COEF_DEPTH);
      load_and_check(address, table_model[address], "committed word");
    end
  endtask

  task automatic test_calibration_codes();
    // The last row has CAL_MIN below the floor, which the corrector raises to the floor itself.
    int settings[7][3] = '{
        '{CAL_MIN_RESET, CAL_MAX_RESET, BIN_DEFAULT_RESET},
        '{100, 900, 1234},
        '{CAL_FLOOR, CAL_FLOOR, 0},
        '{1023, 1023, 65535},
        '{600, 400, 40000},
        '{17, 1022, 1},
        '{5, 40, 2500}
    };
    raw_hit_t hit;
    test_name = "calibration codes";
    foreach (settings[index]) begin
      set_config(settings[index][0], settings[index][1], settings[index][2]);
      idle(2);
      send_start(1'b1);
      for (int code = 0; code < CAL_CODES; code++) begin
        hit = random_hit();
        hit.cal = CAL_W'(code);
        send_hit(hit);
      end
      send_end();
      drain();
    end
    set_config(CAL_MIN_RESET, CAL_MAX_RESET, BIN_DEFAULT_RESET);
  endtask

  task automatic test_random_events();
    raw_hit_t hit;
    int hits;
    test_name = "random events";
    for (int event_index = 0; event_index < RANDOM_EVENTS; event_index++) begin
      if (random_below(4) == 0) begin
        set_config(CAL_FLOOR + random_below(200), 500 + random_below(524),
                   random_below(1 << BIN_W));
      end
      // Hits in flight could see either word of a commit, so they are drained first.
      if (random_below(3) == 0) begin
        drain();
        commit(random_below(COEF_DEPTH), random_word());
      end

      send_start(random_below(4) != 0);
      hits = random_below(MAX_RANDOM_HITS + 1);
      if (hits == 0) begin
        send_end();  // straight after its START
      end else begin
        idle(random_below(3));
        for (int k = 0; k < hits; k++) begin
          hit = random_hit();
          if (random_below(8) != 0) hit.cal = CAL_W'(live_config.cal_min + random_below(64));
          send_hit(hit);
        end
        if (random_below(5) == 0) send_discard();
        else send_end();
      end
      if (random_below(2) == 0) drain();
    end
    drain();
  endtask

  task automatic test_extremes();
    raw_hit_t hit;
    logic [COEF_DATA_W-1:0] words[6] = '{
        {16'sh8000, 16'sh8000, 16'sh8000},
        {16'sh7FFF, 16'sh7FFF, 16'sh7FFF},
        {16'sh7FFF, 16'sh8000, 16'sh7FFF},
        {16'sh8000, 16'sh7FFF, 16'sh8000},
        {16'sh0000, 16'sh0000, 16'sh8000},
        {16'sh0000, 16'sh0000, 16'sh7FFF}
    };
    int toas[3] = '{0, 1, 1023};
    int tots[3] = '{0, 1, 511};
    int codes[4] = '{CAL_FLOOR, CAL_FLOOR + 1, 1022, 1023};
    test_name = "extremes";
    set_config(CAL_FLOOR, CAL_MAX_RESET, 65535);
    foreach (words[index]) commit(index, words[index]);
    for (int correct = 0; correct < 2; correct++) begin
      send_start(correct != 0);
      foreach (words[index]) begin
        foreach (toas[a]) begin
          foreach (tots[b]) begin
            foreach (codes[c]) begin
              hit = random_hit();
              hit.column = COLUMN_W'(index / 16);
              hit.row = ROW_W'(index % 16);
              hit.toa = TOA_W'(toas[a]);
              hit.tot = TOT_W'(tots[b]);
              hit.cal = CAL_W'(codes[c]);
              send_hit(hit);
            end
          end
        end
      end
      // fallback with the largest bin width
      hit = random_hit();
      hit.column = '0;
      hit.row = '0;
      hit.toa = '1;
      hit.tot = '1;
      hit.cal = '0;
      send_hit(hit);
      send_end();
      drain();
    end
    set_config(CAL_MIN_RESET, CAL_MAX_RESET, BIN_DEFAULT_RESET);
  endtask

  // Upsets planted in the SRAM model: a double error gives w = 0 and the coefficient-error flag,
  // a single error is corrected. The scrubber must find both within its period.
  task automatic test_upsets();
    localparam int DOUBLE_PIXEL = 77;
    localparam int SINGLE_PIXEL = 201;
    logic [COEF_WORD_W-1:0] clean_single;
    logic [COEF_DATA_W-1:0] word;
    raw_hit_t hit;
    int first_bit;
    int second_bit;
    int single_bit;
    int singles_before;
    int doubles_before;

    test_name = "upsets";
    word = {16'sh1234, 16'shF00D, 16'sh0321};
    commit(DOUBLE_PIXEL, word);
    commit(SINGLE_PIXEL, word);
    drain();
    singles_before = singles_counted;
    doubles_before = doubles_counted;

    first_bit = random_below(COEF_DATA_W);
    second_bit = (first_bit + 1 + random_below(COEF_DATA_W - 1)) % COEF_DATA_W;
    `COEF_MEMORY[DOUBLE_PIXEL][first_bit] ^= 1'b1;
    `COEF_MEMORY[DOUBLE_PIXEL][second_bit] ^= 1'b1;
    clean_single = `COEF_MEMORY[SINGLE_PIXEL];
    single_bit = random_below(COEF_DATA_W);
    `COEF_MEMORY[SINGLE_PIXEL][single_bit] ^= 1'b1;

    for (int correct = 1; correct >= 0; correct--) begin
      send_start(correct != 0);
      for (int k = 0; k < 4; k++) begin
        hit = random_hit();
        hit.column = COLUMN_W'(DOUBLE_PIXEL / 16);
        hit.row = ROW_W'(DOUBLE_PIXEL % 16);
        send_hit(hit, 1'b1);
        hit = random_hit();
        hit.column = COLUMN_W'(SINGLE_PIXEL / 16);
        hit.row = ROW_W'(SINGLE_PIXEL % 16);
        send_hit(hit);
      end
      send_end();
      drain();
    end
    check(coef_errors_seen >= 4, "hits with the coefficient-error flag were checked");
    load_and_check(SINGLE_PIXEL, word, "word with a single error");

    idle(SCRUB_PERIOD + DRAIN_CYCLES);
    check(singles_counted - singles_before == 1,
          $sformatf("%0d single errors counted, want 1", singles_counted - singles_before));
    check(doubles_counted - doubles_before >= 1, "double error counted by the scrubber");
    check(`COEF_MEMORY[SINGLE_PIXEL] == clean_single, "single error written back");

    // a commit replaces the bad word
    commit(DOUBLE_PIXEL, word);
    send_start(1'b1);
    hit = random_hit();
    hit.column = COLUMN_W'(DOUBLE_PIXEL / 16);
    hit.row = ROW_W'(DOUBLE_PIXEL % 16);
    send_hit(hit);
    send_end();
    drain();
  endtask

  // SCRUB REWIND
  // Every word holds a single error while hits come exactly five cycles apart. A scrub answer
  // then lands in a hit's cycle while the write-back before it still waits, which sends the
  // scrubber back to that word. Every word must be repaired and counted once.
  task automatic test_scrub_rewind();
    localparam int HIT_SPACING = 5;
    localparam int SPACED_HITS = 800;
    logic [COEF_WORD_W-1:0] clean[COEF_DEPTH];
    raw_item_t raw;
    int flipped_bit;
    int singles_before;
    int dirty;

    test_name = "scrub rewind";
    drain();
    idle(SCRUB_PERIOD);
    singles_before = singles_counted;
    for (int address = 0; address < COEF_DEPTH; address++) begin
      flipped_bit = random_below(COEF_DATA_W);
      clean[address] = `COEF_MEMORY[address];
      `COEF_MEMORY[address][flipped_bit] ^= 1'b1;
    end

    send_start(1'b1);
    for (int k = 0; k < SPACED_HITS; k++) begin
      raw = '0;
      raw.kind = ITEM_HIT;
      raw.payload.hit.hit = random_hit();
      send(raw, corrected_item(raw.payload.hit.hit, 1'b1, 1'b0));
      idle(HIT_SPACING - 1);
    end
    send_end();
    drain();

    idle(SCRUB_PERIOD + DRAIN_CYCLES);
    dirty = 0;
    for (int address = 0; address < COEF_DEPTH; address++) begin
      if (`COEF_MEMORY[address] != clean[address]) dirty++;
    end
    check(dirty == 0, $sformatf("%0d words still hold their single error", dirty));
    check(singles_counted - singles_before == COEF_DEPTH,
          $sformatf("%0d single errors counted, want %0d", singles_counted - singles_before,
                    COEF_DEPTH));
  endtask

  // REQUESTS DURING THE CLEAR
  // A commit and a load that arrive while the table is cleared are served once the clear is
  // done, the commit first.
  task automatic test_requests_during_clear();
    localparam int CLEAR_PIXEL = 45;
    logic [COEF_DATA_W-1:0] word;

    test_name = "requests during clear";
    word = random_word();
    commit(CLEAR_PIXEL, word);
    request = '0;
    request.load = 1'b1;
    request.address = COEF_ADDR_W'(CLEAR_PIXEL);
    @(negedge clk);
    request = '0;
    idle(CLEAR_CYCLES + SETTLE_CYCLES);
    check(response.valid === 1'b1 && response.data === word,
          $sformatf("load during the clear gave valid %b data %h, want %h", response.valid,
                    response.data, word));
    load_and_check(CLEAR_PIXEL, word, "word committed during the clear");
  endtask

  // SCRUB WRITE-BACK AGAINST A COMMIT
  // Accesses of one table word and of the word the scrubber reads RACE_LEAD steps before it,
  // seen at the SRAM model's port. With no load and no hit of these pixels, every read of them
  // is the scrubber's.
  int watched_address = -1;
  int trigger_address = -1;
  longint watched_reads[$];
  longint watched_writes[$];
  longint trigger_reads[$];

  always @(posedge clk) begin
    if (watched_address >= 0 && `COEF_PORT.i_enable === 1'b1) begin
      if (`COEF_PORT.i_address == COEF_ADDR_W'(watched_address)) begin
        if (`COEF_PORT.i_write === 1'b1) watched_writes.push_back(cycle);
        else watched_reads.push_back(cycle);
      end
      if (`COEF_PORT.i_address == COEF_ADDR_W'(trigger_address) && `COEF_PORT.i_write === 1'b0)
        trigger_reads.push_back(cycle);
    end
  end

  task automatic wait_read(ref longint reads[$], input longint after, output longint at);
    at = -1;
    for (int waited = 0; waited < 2 * SCRUB_PERIOD && at < 0; waited++) begin
      @(negedge clk);
      foreach (reads[index]) if (at < 0 && reads[index] > after) at = reads[index];
    end
  endtask

  bit busy_stop;

  task automatic busy_hits(input int first_avoided, input int second_avoided);
    raw_hit_t hit;
    send_start(1'b1);
    while (!busy_stop) begin
      hit = random_hit();
      while ({hit.column, hit.row} == COEF_ADDR_W'(first_avoided) ||
             {hit.column, hit.row} == COEF_ADDR_W'(second_avoided))
        hit.row = hit.row + 1'b1;
      send_hit(hit);
    end
    send_end();
  endtask

  // One run per delay: a bit of the word is flipped when the scrubber reads the trigger word,
  // shortly before it reads the flipped one, and a new word is committed that many cycles after
  // the flip. The scrubber must not put the old word back.
  task automatic test_scrub_commit(input bit busy);
    int address;
    int bit_index;
    int read_near_commit = 0;
    int second_writes = 0;
    longint first_read;
    longint second_read;
    longint trigger_read;
    longint period;
    longint lead;
    longint read_at;
    longint flip_cycle;
    longint commit_cycle;
    logic [COEF_DATA_W-1:0] old_word;
    logic [COEF_DATA_W-1:0] new_word;
    raw_hit_t hit;

    test_name = busy ? "scrub and commit, busy" : "scrub and commit, idle";
    address = random_below(COEF_DEPTH);
    watched_address = address;
    trigger_address = (address + COEF_DEPTH - RACE_LEAD) % COEF_DEPTH;
    watched_reads.delete();
    trigger_reads.delete();
    wait_read(watched_reads, cycle, first_read);
    wait_read(trigger_reads, first_read, trigger_read);
    wait_read(watched_reads, trigger_read, second_read);
    check(first_read >= 0 && second_read >= 0 && trigger_read >= 0,
          $sformatf("scrubber read words %0d and %0d", address, trigger_address));
    if (first_read < 0 || second_read < 0 || trigger_read < 0) return;
    period = second_read - first_read;
    lead = second_read - trigger_read;

    for (int delay = 0; delay < RACE_DELAYS; delay++) begin
      old_word = random_word();
      new_word = random_word();
      if (new_word == old_word) new_word = ~old_word;
      bit_index = random_below(COEF_DATA_W);
      commit(address, old_word);
      watched_reads.delete();
      watched_writes.delete();
      trigger_reads.delete();
      busy_stop = 1'b0;
      flip_cycle = -1;
      commit_cycle = -1;

      fork
        if (busy) busy_hits(address, trigger_address);
        begin
          wait_read(trigger_reads, cycle, read_at);
          if (read_at >= 0) begin
            `COEF_MEMORY[address][bit_index] ^= 1'b1;
            flip_cycle = cycle;
            idle(delay);
            commit_cycle = cycle;
            commit(address, new_word);
            while (cycle < flip_cycle + longint'(RACE_CHECK_CYCLES)) @(negedge clk);
          end
          busy_stop = 1'b1;
        end
      join
      drain();

      check(flip_cycle >= 0,
            $sformatf("delay %0d: scrubber read word %0d", delay, trigger_address));
      read_at = -1;
      foreach (watched_reads[index])
        if (watched_reads[index] >= flip_cycle &&
            watched_reads[index] <= commit_cycle + longint'(COEF_ACCESS_CYCLES))
          read_at = watched_reads[index];
      if (read_at >= 0) read_near_commit++;
      if (watched_writes.size() > 1) second_writes++;
      check(`COEF_MEMORY[address][COEF_DATA_W-1:0] == new_word,
            $sformatf("delay %0d, bit %0d: word %0d holds %h, committed %h over %h", delay,
                      bit_index, address, `COEF_MEMORY[address][COEF_DATA_W-1:0], new_word,
                      old_word));
      load_and_check(address, new_word, $sformatf("delay %0d", delay));

      send_start(1'b1);
      for (int k = 0; k < RACE_HITS; k++) begin
        hit = random_hit();
        hit.column = COLUMN_W'(address / 16);
        hit.row = ROW_W'(address % 16);
        hit.cal = CAL_W'(live_config.cal_min + random_below(64));
        send_hit(hit);
      end
      send_end();
      drain();
    end
    watched_address = -1;
    check(read_near_commit > 0, "a scrub read of the flipped word fell near a commit");
    $display("%s: word %0d read every %0d cycles and %0d after word %0d, %0d runs with a scrub read between flip and commit, %0d with a write besides the commit",
             test_name, address, period, lead, trigger_address, read_near_commit, second_writes);
  endtask

  // WATCHDOG
  initial begin
    for (longint count = 0; count < CYCLE_LIMIT; count++) @(posedge clk);
    $display("watchdog: no end after %0d cycles in %s", CYCLE_LIMIT, test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    item_valid = 1'b0;
    item = '0;
    request = '0;
    live_config = '0;
    set_config(CAL_MIN_RESET, CAL_MAX_RESET, BIN_DEFAULT_RESET);
    event_correct = 1'b1;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    @(negedge clk);

    apply_reset();
    test_during_clear(20);
    idle(CLEAR_CYCLES);
    test_commit_all();
    test_calibration_codes();
    test_random_events();
    test_extremes();
    test_upsets();
    test_scrub_commit(1'b0);
    test_scrub_commit(1'b1);
    test_scrub_rewind();

    // a second reset: the SRAM still holds the old words while the clear runs
    apply_reset();
    test_during_clear(40);

    apply_reset();
    test_requests_during_clear();

    check(table_mismatch === 1'b0 && corrector_mismatch === 1'b0, "no copy mismatch");
    $display("%0d hits checked, %0d with the fallback flag, %0d with the coefficient error",
             hits_checked, fallbacks_seen, coef_errors_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
