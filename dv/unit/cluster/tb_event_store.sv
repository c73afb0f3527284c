module tb_event_store;
  import fv_cluster_pkg::*;

  localparam int COPIES = fv_pkg::TMR_COPIES;
  localparam int L1ID_W = fv_pkg::L1ID_W;
  localparam int WORD_W = STORE_WORD_W;
  localparam int SLOT_W = BOUNDARY_DATA_W + BOUNDARY_CODE_W;
  localparam int COUNT_LIMIT = (1 << RUN_COUNT_W) - 1;
  localparam int LOG_LIMIT = 30;  // failure messages printed
  localparam int FIXED_CYCLES = 60_000;  // directed tests
  localparam int EVENT_CYCLES = 150;  // per random event
  localparam int DRAIN_LIMIT = 20_000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                               rst_n;
  logic            [      COPIES-1:0] rst_tmr_n;
  logic                               item_valid;
  item_t                              item;
  logic                               tap_valid;
  item_kind_e                         tap_kind;
  corrected_hit_t                               tap_hit;
  settings_t                          tap_settings;
  logic                               read_valid;
  logic            [STORE_ADDR_W-1:0] read_address;
  logic                               read_ready;
  logic                               response_valid;
  store_response_t                    response;
  logic                               head_valid;
  boundary_head_t                     head;
  logic                               head_pop;
  logic                               release_event;
  logic            [ STORE_PTR_W-1:0] release_words;
  logic                               reader_idle;
  logic            [ STORE_PTR_W-1:0] level;
  logic                               count_dropped;
  logic                               count_truncated;
  logic                               count_run_overflow;
  logic                               count_store_error;
  logic                               count_cal_fallback;
  logic                               mismatch;

  fv_event_store dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_rst_tmr_n         (rst_tmr_n),
      .i_item_valid        (item_valid),
      .i_item              (item),
      .o_tap_valid         (tap_valid),
      .o_tap_kind          (tap_kind),
      .o_tap_hit           (tap_hit),
      .o_tap_settings      (tap_settings),
      .i_read_valid        (read_valid),
      .i_read_address      (read_address),
      .o_read_ready        (read_ready),
      .o_response_valid    (response_valid),
      .o_response          (response),
      .o_head_valid        (head_valid),
      .o_head              (head),
      .i_head_pop          (head_pop),
      .i_release           (release_event),
      .i_release_words     (release_words),
      .i_reader_idle       (reader_idle),
      .o_level             (level),
      .o_count_dropped     (count_dropped),
      .o_count_truncated   (count_truncated),
      .o_count_run_overflow(count_run_overflow),
      .o_count_store_error (count_store_error),
      .o_count_cal_fallback(count_cal_fallback),
      .o_mismatch          (mismatch)
  );

  // RESULTS
  int cycle = 0;
  int cycle_limit = FIXED_CYCLES;
  int passed = 0;
  int failed = 0;
  string test_name = "reset";

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= LOG_LIMIT) $display("FAIL %s cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // RANDOM NUMBERS
  longint unsigned random_state = 64'h9E3779B97F4A7C15;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic bit chance(input int percent);
    return random_below(100) < percent;
  endfunction

  // REFERENCE MODEL
  // The model follows the store rules of the cluster engine interface specification (Event store,
  // truncation and dropped events), cycle by cycle. An item is written in the cycle after it is
  // driven, and a waiting run is placed in the first cycle with list room whose item is not an END.
  typedef enum int {
    MODEL_NONE,
    MODEL_STORED,
    MODEL_DROPPED
  } model_event_e;

  typedef struct {
    int    gap;
    item_t item;
  } queued_item_t;

  typedef struct {
    int          due;
    int          address;
    store_data_t data;
    int          flips;
  } pending_read_t;

  typedef struct {
    bit is_word;
    int index;    // address, or list position
    int bits;
  } flip_request_t;

  int                               reset_left = 0;

  // write side
  logic          [ STORE_PTR_W-1:0] model_open;
  logic          [ STORE_PTR_W-1:0] model_committed;
  logic          [ STORE_PTR_W-1:0] model_free;
  model_event_e                     model_event;
  bit                               model_truncated;
  settings_t                        model_settings;
  logic          [      L1ID_W-1:0] model_l1id;
  store_data_t                      model_memory        [   STORE_DEPTH];
  logic          [      WORD_W-1:0] model_word_flip     [   STORE_DEPTH];

  // event list
  boundary_t                        model_list          [             $];
  int                               model_list_slot     [             $];
  int                               model_pushes;
  logic          [      SLOT_W-1:0] model_slot_flip     [BOUNDARY_DEPTH];

  // dropped run
  bit                               run_waiting;
  logic          [      L1ID_W-1:0] run_first;
  int                               run_count;
  int                               run_second;
  logic          [ROC_STATUS_W-1:0] run_status;
  bit                               run_flag;

  // item in the write stage
  bit                               stage_valid;
  item_t                            stage_item;

  // counter steps, expected for the next cycle and in total
  bit                               step_dropped;
  bit                               step_truncated;
  bit                               step_run_overflow;
  bit                               step_fallback;
  int                               expect_store_errors;
  int                               seen_store_errors;
  int                               seen_dropped;
  int                               seen_run_overflow;

  // traffic
  queued_item_t                     item_queue          [             $];
  int                               item_gap;
  flip_request_t                    flip_queue          [             $];

  // reader
  typedef enum int {
    READER_IDLE,
    READER_READ
  } reader_e;

  reader_e       reader;
  bit            reader_enable;
  int            pop_percent;
  int            read_percent;
  int            pop_budget;  // pops left, or -1 for no limit
  int            reader_start;
  int            reader_words;
  int            reader_next;
  pending_read_t pending                                      [$];
  int            head_wait;

  // edges reached
  int            cover_admit_two;
  int            cover_drop_one;
  int            cover_drop_zero;
  int            cover_hit_two;
  int            cover_cut_one;
  int            cover_list_full;
  int            cover_list_run;
  int            cover_join_first;
  int            cover_join_second;
  int            cover_lost;
  int            cover_lost_at_limit;
  int            cover_rollback;
  int            cover_recover;
  int            cover_flag_entry;
  int            cover_word_single;
  int            cover_word_double;
  int            cover_slot_single;
  int            cover_slot_double;
  int            cover_wait_ready;
  int            cover_error_pair;

  function automatic int ones(input logic [WORD_W-1:0] value);
    int total = 0;
    for (int i = 0; i < WORD_W; i++) total += int'(value[i]);
    return total;
  endfunction

  function automatic void model_reset();
    model_open = '0;
    model_committed = '0;
    model_free = '0;
    model_event = MODEL_NONE;
    model_truncated = 1'b0;
    model_settings = '0;
    model_l1id = '0;
    foreach (model_word_flip[i]) model_word_flip[i] = '0;
    foreach (model_slot_flip[i]) model_slot_flip[i] = '0;
    model_list.delete();
    model_list_slot.delete();
    model_pushes = 0;
    run_waiting = 1'b0;
    run_first = '0;
    run_count = 0;
    run_second = 0;
    run_status = '0;
    run_flag = 1'b0;
    stage_valid = 1'b0;
    step_dropped = 1'b0;
    step_truncated = 1'b0;
    step_run_overflow = 1'b0;
    step_fallback = 1'b0;
    expect_store_errors = 0;
    seen_store_errors = 0;
    seen_dropped = 0;
    seen_run_overflow = 0;
    item_queue.delete();
    item_gap = 0;
    flip_queue.delete();
    reader = READER_IDLE;
    pending.delete();
    head_wait = 0;
  endfunction

  // Expected words
  function automatic store_data_t start_word(input item_t it);
    store_data_t word = '0;
    word.kind = WORD_START;
    word.body = STORE_BODY_W'(it.payload.start.header);
    return word;
  endfunction

  function automatic store_data_t hit_word(input item_t it);
    store_data_t word = '0;
    word.kind = WORD_HIT;
    word.body = STORE_BODY_W'(it.payload.hit.hit);
    return word;
  endfunction

  function automatic store_data_t end_word(input item_t it, input bit truncated);
    store_end_t  body = '0;
    store_data_t word = '0;
    body.truncated = truncated;
    body.roc_status = it.payload.finish.finish.roc_status;
    body.hit_count = it.payload.finish.finish.hit_count;
    body.input_error = it.payload.finish.finish.input_error;
    word.kind = WORD_END;
    word.body = STORE_BODY_W'(body);
    return word;
  endfunction

  function automatic void model_push(input boundary_t entry);
    int slot = model_pushes % BOUNDARY_DEPTH;
    model_list.push_back(entry);
    model_list_slot.push_back(slot);
    model_slot_flip[slot] = '0;
    model_pushes++;
  endfunction

  function automatic void model_write(input store_data_t word);
    int address = int'(model_open[STORE_ADDR_W-1:0]);
    model_memory[address] = word;
    model_word_flip[address] = '0;
    model_open = model_open + STORE_PTR_W'(1);
  endfunction

  // Dropped event joins the run, or is lost.
  function automatic void model_drop(input logic [L1ID_W-1:0] l1id,
                                     input logic [ROC_STATUS_W-1:0] status);
    step_dropped = 1'b1;
    if (!run_waiting) begin
      run_waiting = 1'b1;
      run_first   = l1id;
      run_count   = 1;
      run_second  = 0;
      run_status  = status;
    end else if ((run_second == 0) && (l1id == L1ID_W'(int'(run_first) + run_count))
        && (run_count < COUNT_LIMIT)) begin
      run_count++;
      run_status |= status;
      cover_join_first++;
    end else if ((int'(l1id) == run_second) && (run_second < COUNT_LIMIT)) begin
      run_second++;
      run_status |= status;
      cover_join_second++;
    end else begin
      step_run_overflow = 1'b1;
      run_flag = 1'b1;
      cover_lost++;
      if ((run_count == COUNT_LIMIT) || (run_second == COUNT_LIMIT)) cover_lost_at_limit++;
    end
  endfunction

  // ONE CYCLE
  // Runs at the falling edge: checks the outputs of the cycle, drives the inputs and steps the
  // model to the next rising edge.
  task automatic step();
    logic [STORE_PTR_W-1:0] used;
    bit word_room;
    int list_count;
    int free_entries;
    bit list_room;
    bit start, hit, finish, discard, admit, store_hit, cut_hit, write_end, drop_end, rollback;
    bit write, place_run, recover;
    bit pop_ready;
    logic [STORE_PTR_W-1:0] committed_before;
    boundary_t expected;
    boundary_t entry;
    pending_read_t request;
    int slot_flips;

    cycle++;
    if (cycle > cycle_limit) begin
      $display("watchdog: %0d cycles passed in %s", cycle_limit, test_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      rst_tmr_n = '0;
      item_valid = 1'b0;
      item = '0;
      read_valid = 1'b0;
      read_address = '0;
      head_pop = 1'b0;
      release_event = 1'b0;
      release_words = '0;
      reader_idle = 1'b1;
      model_reset();
      return;
    end
    rst_n = 1'b1;
    rst_tmr_n = '1;

    // WRITE-STAGE DECISION
    used = model_open - model_free;
    word_room = (used <= STORE_PTR_W'(STORE_DEPTH - 2));
    list_count = model_list.size();
    free_entries = BOUNDARY_DEPTH - list_count;
    list_room = free_entries > int'(run_waiting);

    start = stage_valid && (stage_item.kind == ITEM_START);
    hit = stage_valid && (stage_item.kind == ITEM_HIT);
    finish = stage_valid && (stage_item.kind == ITEM_END);
    discard = stage_valid && (stage_item.kind == ITEM_DISCARD);

    admit = start && word_room && list_room;
    store_hit = hit && (model_event == MODEL_STORED) && word_room;
    cut_hit = hit && (model_event == MODEL_STORED) && !word_room;
    write_end = finish && (model_event == MODEL_STORED);
    drop_end = finish && (model_event == MODEL_DROPPED);
    rollback = discard && (model_event == MODEL_STORED);
    write = admit || store_hit || write_end;
    place_run = run_waiting && !finish && (free_entries > 0);

    if (admit && (used == STORE_PTR_W'(STORE_DEPTH - 2))) cover_admit_two++;
    if (start && !admit && list_room && (used == STORE_PTR_W'(STORE_DEPTH - 1))) cover_drop_one++;
    if (start && !admit && list_room && (used == STORE_PTR_W'(STORE_DEPTH))) cover_drop_zero++;
    if (store_hit && (used == STORE_PTR_W'(STORE_DEPTH - 2))) cover_hit_two++;
    if (cut_hit && (used == STORE_PTR_W'(STORE_DEPTH - 1))) cover_cut_one++;
    if (start && word_room && (free_entries == 0)) cover_list_full++;
    if (start && word_room && run_waiting && (free_entries == 1)) cover_list_run++;
    if (rollback) cover_rollback++;

    // OUTPUT CHECKS
    check(tap_valid === (admit || store_hit || write_end || rollback), $sformatf(
          "tap valid %b, expected %b", tap_valid, admit || store_hit || write_end || rollback));
    if (tap_valid === 1'b1) begin
      check(tap_kind === stage_item.kind, $sformatf(
            "tap kind %s, expected %s", tap_kind.name(), stage_item.kind.name()));
      if (stage_item.kind == ITEM_HIT) begin
        check(tap_hit === stage_item.payload.hit.hit, "tap hit");
      end
      if (stage_item.kind == ITEM_START) begin
        check(tap_settings === stage_item.payload.start.settings, "tap settings");
      end
    end
    check(read_ready === !write, $sformatf("read ready %b with write %b", read_ready, write));
    check(level === used, $sformatf("level %0d, expected %0d", level, used));
    check(mismatch === 1'b0, "copy mismatch");

    check(count_dropped === step_dropped, "dropped step");
    check(count_truncated === step_truncated, "truncated step");
    check(count_run_overflow === step_run_overflow, "run-overflow step");
    check(count_cal_fallback === step_fallback, "fallback step");
    if (count_store_error === 1'b1) seen_store_errors++;
    if (count_dropped === 1'b1) seen_dropped++;
    if (count_run_overflow === 1'b1) seen_run_overflow++;
    step_dropped = 1'b0;
    step_truncated = 1'b0;
    step_run_overflow = 1'b0;
    step_fallback = 1'b0;

    // responses
    if ((pending.size() != 0) && (pending[0].due == cycle)) begin
      request = pending.pop_front();
      check(response_valid === 1'b1, $sformatf("no response for address %0d", request.address));
      if (request.flips >= 2) begin
        check(response.uncorrectable === 1'b1, $sformatf(
              "double error at %0d not reported", request.address));
        if (response.uncorrectable === 1'b1) expect_store_errors++;
      end else begin
        check(response.data === request.data, $sformatf(
              "word at %0d: %h, expected %h", request.address, response.data, request.data));
        check(response.corrected === (request.flips == 1), $sformatf(
              "corrected flag %b at %0d", response.corrected, request.address));
        check(response.uncorrectable === 1'b0, $sformatf(
              "uncorrectable flag at %0d", request.address));
      end
    end else begin
      check(response_valid === 1'b0, "response without request");
    end

    // head
    if (head_valid === 1'b1) begin
      head_wait = 0;
      check(list_count != 0, "head valid with an empty list");
      if (list_count != 0) begin
        expected   = model_list[0];
        slot_flips = ones(WORD_W'(model_slot_flip[model_list_slot[0]]));
        if (slot_flips >= 2) begin
          check(head.uncorrectable === 1'b1, "double error in the head not reported");
        end else begin
          check(head.uncorrectable === 1'b0, "head reported uncorrectable");
          check(head.entry === expected, $sformatf("head %h, expected %h", head.entry, expected));
        end
      end
    end else if (list_count != 0) begin
      head_wait++;
      check(head_wait <= 2, "head not shown within two cycles");
    end else begin
      head_wait = 0;
    end

    // READER
    head_pop = 1'b0;
    read_valid = 1'b0;
    read_address = '0;
    release_event = 1'b0;
    release_words = '0;
    reader_idle = (reader == READER_IDLE);

    pop_ready = reader_enable && (head_valid === 1'b1) && (pop_budget != 0);
    if ((reader == READER_IDLE) && pop_ready && chance(pop_percent)) begin
      head_pop = 1'b1;
      if (pop_budget > 0) pop_budget--;
      entry = (list_count != 0) ? model_list[0] : head.entry;
      if (head.uncorrectable === 1'b1) begin
        expect_store_errors++;
      end else if (!entry.run) begin
        reader = READER_READ;
        reader_start = int'(entry.body.event_entry.start);
        reader_words = int'(entry.body.event_entry.words);
        reader_next = 0;
        if (entry.body.event_entry.run_overflow) cover_flag_entry++;
      end
    end else if (reader == READER_READ) begin
      // An uncorrectable entry needs no reads, so it may be taken while responses arrive.
      if (pop_ready && (head.uncorrectable === 1'b1) && (response_valid === 1'b1) && chance(
              pop_percent
          )) begin
        head_pop = 1'b1;
        if (pop_budget > 0) pop_budget--;
        expect_store_errors++;
        if (response.uncorrectable === 1'b1) cover_error_pair++;
      end
      if ((reader_next < reader_words) && chance(read_percent)) begin
        read_valid   = 1'b1;
        read_address = STORE_ADDR_W'(reader_start + reader_next);
        if (read_ready === 1'b1) begin
          request.due = cycle + STORE_READ_LATENCY;
          request.address = int'(read_address);
          request.data = model_memory[request.address];
          request.flips = ones(model_word_flip[request.address]);
          pending.push_back(request);
          reader_next++;
        end else begin
          cover_wait_ready++;
        end
      end else if ((reader_next == reader_words) && (pending.size() == 0)) begin
        release_event = 1'b1;
        release_words = STORE_PTR_W'(reader_words);
        reader = READER_IDLE;
      end
    end

    // MODEL STEP
    recover = (list_count == 0) && reader_idle;
    committed_before = model_committed;
    if (recover && (model_free != model_committed)) cover_recover++;

    if (head_pop) begin
      void'(model_list.pop_front());
      void'(model_list_slot.pop_front());
    end

    if (start) begin
      model_truncated = 1'b0;
      model_settings = stage_item.payload.start.settings;
      model_l1id = stage_item.payload.start.header.l1id;
      model_event = admit ? MODEL_STORED : MODEL_DROPPED;
      if (admit) model_write(start_word(stage_item));
    end
    if (store_hit) begin
      model_write(hit_word(stage_item));
      step_fallback = stage_item.payload.hit.hit.flags.cal_fallback;
    end
    if (cut_hit) model_truncated = 1'b1;
    if (write_end) begin
      entry = '0;
      entry.run = 1'b0;
      entry.body.event_entry.start = model_committed[STORE_ADDR_W-1:0];
      entry.body.event_entry.words = model_open - model_committed + STORE_PTR_W'(1);
      entry.body.event_entry.singles = model_settings.singles;
      entry.body.event_entry.time_cut = model_settings.time_cut;
      entry.body.event_entry.run_overflow = run_flag;
      run_flag = 1'b0;
      model_write(end_word(stage_item, model_truncated));
      model_committed = model_open;
      model_push(entry);
      step_truncated = model_truncated;
    end
    if (drop_end) model_drop(model_l1id, stage_item.payload.finish.finish.roc_status);
    if (rollback) model_open = model_committed;
    if (finish || discard) model_event = MODEL_NONE;

    if (place_run) begin
      entry = '0;
      entry.run = 1'b1;
      entry.body.run_entry.first_l1id = run_first;
      entry.body.run_entry.count = RUN_COUNT_W'(run_count);
      entry.body.run_entry.second_count = RUN_COUNT_W'(run_second);
      entry.body.run_entry.roc_status = run_status;
      model_push(entry);
      run_waiting = 1'b0;
    end

    if (recover) begin
      model_free = committed_before;
    end else if (release_event) begin
      model_free = model_free + release_words;
    end

    // UPSETS
    while (flip_queue.size() != 0) begin
      flip_request_t flip;
      flip = flip_queue.pop_front();
      inject(flip);
    end

    // ITEMS
    stage_valid = 1'b0;
    item_valid  = 1'b0;
    if (item_gap > 0) begin
      item_gap--;
    end else if (item_queue.size() != 0) begin
      queued_item_t next;
      next = item_queue.pop_front();
      item_valid = 1'b1;
      item = next.item;
      stage_valid = 1'b1;
      stage_item = next.item;
      if (item_queue.size() != 0) item_gap = item_queue[0].gap;
    end
  endtask

  // Upsets go into the SRAM model and the event list array, and into the model's record of them.
  function automatic void inject(input flip_request_t flip);
    int first_bit;
    int second_bit;
    first_bit = random_below(flip.is_word ? WORD_W : SLOT_W);
    do begin
      second_bit = random_below(flip.is_word ? WORD_W : SLOT_W);
    end while (second_bit == first_bit);
    // A word or entry takes upsets once, because three flips may pass for one.
    if (flip.is_word) begin
      logic [WORD_W-1:0] mask = '0;
      if (model_word_flip[flip.index] != '0) return;
      mask[first_bit] = 1'b1;
      if (flip.bits == 2) mask[second_bit] = 1'b1;
      dut.u_memory.u_model.memory[flip.index] = dut.u_memory.u_model.memory[flip.index] ^ mask;
      model_word_flip[flip.index] ^= mask;
      if (flip.bits == 2) cover_word_double++;
      else cover_word_single++;
    end else if (flip.index < model_list.size()) begin
      logic [SLOT_W-1:0] mask = '0;
      int slot = model_list_slot[flip.index];
      if (model_slot_flip[slot] != '0) return;
      mask[first_bit] = 1'b1;
      if (flip.bits == 2) mask[second_bit] = 1'b1;
      dut.u_list.boundary_slot_r[slot] = dut.u_list.boundary_slot_r[slot] ^ mask;
      model_slot_flip[slot] ^= mask;
      if (flip.bits == 2) cover_slot_double++;
      else cover_slot_single++;
    end
  endfunction

  initial begin
    rst_n = 1'b0;
    rst_tmr_n = '0;
    item_valid = 1'b0;
    item = '0;
    read_valid = 1'b0;
    read_address = '0;
    head_pop = 1'b0;
    release_event = 1'b0;
    release_words = '0;
    reader_idle = 1'b1;
    reset_left = 4;
    forever begin
      @(negedge clk);
      step();
    end
  end

  // TRAFFIC
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut();
    $display("%s: from cycle %0d, %0d checks passed", test_name, cycle, passed);
    reset_left = 4;
    tick(6);
  endtask

  function automatic void send(input item_t it, input int gap);
    if (item_queue.size() == 0 && item_gap == 0) item_gap = gap;
    item_queue.push_back('{gap: gap, item: it});
  endfunction

  function automatic item_t start_item(input logic [L1ID_W-1:0] l1id);
    item_t it = '0;
    longint unsigned draw = next_random();
    it.kind = ITEM_START;
    it.payload.start.header = header_t'(draw);
    it.payload.start.header.l1id = l1id;
    it.payload.start.settings = settings_t'(next_random());
    return it;
  endfunction

  function automatic item_t hit_item();
    item_t it = '0;
    it.kind = ITEM_HIT;
    it.payload.hit.hit = corrected_hit_t'(next_random());
    it.payload.hit.hit.flags.cal_fallback = chance(20);
    return it;
  endfunction

  function automatic item_t end_item();
    item_t it = '0;
    it.kind = ITEM_END;
    it.payload.finish.finish = end_t'(next_random());
    return it;
  endfunction

  function automatic item_t discard_item();
    item_t it = '0;
    it.kind = ITEM_DISCARD;
    // a discard carries no fields; random ones show that none is used
    it.payload = payload_t'(next_random());
    return it;
  endfunction

  // One event: START, hits, then END, or DISCARD after `cut_after` hits when that is not negative.
  // Draws are made one statement at a time, since the order in which arguments are evaluated
  // differs between simulators.
  function automatic void send_event(input logic [L1ID_W-1:0] l1id, input int hits,
                                     input int cut_after = -1, input int gap_max = 3);
    item_t it;
    int gap;
    it  = start_item(l1id);
    gap = random_below(gap_max + 1);
    send(it, gap);
    for (int i = 0; i < hits; i++) begin
      if (i == cut_after) break;
      it  = hit_item();
      gap = random_below(gap_max + 1);
      send(it, gap);
    end
    it  = (cut_after >= 0) && (cut_after <= hits) ? discard_item() : end_item();
    gap = random_below(gap_max + 1);
    send(it, gap);
  endfunction

  task automatic wait_items();
    while ((item_queue.size() != 0) || stage_valid) tick();
    tick(2);
  endtask

  function automatic int words_used();
    logic [STORE_PTR_W-1:0] used = model_open - model_free;
    return int'(used);
  endfunction

  task automatic reader_mode(input bit enable, input int pop = 60, input int read = 70);
    reader_enable = enable;
    pop_percent = pop;
    read_percent = read;
    pop_budget = -1;
  endtask

  // Lets the reader empty the store and checks the counters in total.
  task automatic drain();
    int waited = 0;
    wait_items();
    reader_mode(1'b1, 80, 90);
    while ((model_list.size() != 0) || (reader != READER_IDLE) || run_waiting
        || (model_free != model_committed) || (pending.size() != 0)) begin
      tick();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        check(1'b0, "store did not drain");
        break;
      end
    end
    tick(4);
    check(words_used() == 0, $sformatf("%0d words in use after the drain", words_used()));
    check(seen_store_errors == expect_store_errors, $sformatf(
          "store errors %0d, expected %0d", seen_store_errors, expect_store_errors));
  endtask

  // Fills the store up to `target` words with the reader stopped.
  task automatic fill_to(input int target, inout int l1id);
    reader_mode(1'b0);
    for (int round = 0; words_used() < target; round++) begin
      int hits = target - words_used() - 2;
      if (hits > 150) hits = 150;
      if (round > 2 * BOUNDARY_DEPTH) begin
        check(1'b0, "fill made no progress");
        return;
      end
      check(hits >= 0, "fill target out of reach");
      if (hits < 0) return;
      send_event(L1ID_W'(l1id), hits);
      l1id++;
      wait_items();
    end
  endtask

  // TESTS
  task automatic test_basic();
    test_name = "basic";
    reset_dut();
    reader_mode(1'b1, 50, 60);
    for (int i = 0; i < 60; i++) send_event(L1ID_W'(i), random_below(40));
    drain();
  endtask

  // Admission and truncation at the exact free-space edges
  task automatic test_space_edges();
    int l1id = 0;
    test_name = "space edges";
    reset_dut();
    reader_mode(1'b0);

    // admitted with three words free, one hit stored at two, one cut at one
    fill_to(STORE_DEPTH - 3, l1id);
    send_event(L1ID_W'(l1id++), 2);
    wait_items();
    check(words_used() == STORE_DEPTH, "store full after the edge event");
    // nothing free: dropped
    send_event(L1ID_W'(l1id++), 3);
    wait_items();
    drain();

    // admitted with two words free, its hits cut
    fill_to(STORE_DEPTH - 2, l1id);
    send_event(L1ID_W'(l1id++), 3);
    wait_items();
    drain();

    // one word free: dropped
    fill_to(STORE_DEPTH - 3, l1id);
    send_event(L1ID_W'(l1id++), 0);
    wait_items();
    check(words_used() == STORE_DEPTH - 1, "one word left");
    send_event(L1ID_W'(l1id++), 1);
    wait_items();
    check(words_used() == STORE_DEPTH - 1, "event dropped at one free word");
    drain();
  endtask

  // DISCARD rolls the open event back, with and without hits, and is ignored for a dropped one.
  task automatic test_rollback();
    test_name = "rollback";
    reset_dut();
    reader_mode(1'b1, 40, 50);
    for (int i = 0; i < 40; i++) begin
      int hits = random_below(30);
      if (chance(40)) send_event(L1ID_W'(i), hits, random_below(hits + 1), 2);
      else send_event(L1ID_W'(i), hits, -1, 2);
    end
    wait_items();

    // discards while the store is full
    reader_mode(1'b0);
    begin
      int l1id = 100;
      fill_to(STORE_DEPTH - 10, l1id);
      send_event(L1ID_W'(l1id++), 20, 15, 0);
      send_event(L1ID_W'(l1id++), 20, 9, 0);
      send_event(L1ID_W'(l1id++), 6, -1, 0);
      wait_items();
    end
    drain();
  endtask

  // Dropped runs in sequence, after a restart at 0, with a gap, and the flag on the next event
  task automatic test_runs();
    test_name = "dropped runs";
    reset_dut();
    reader_mode(1'b0);

    // list full
    for (int i = 0; i < BOUNDARY_DEPTH; i++) send_event(L1ID_W'(i), 0, -1, 1);
    wait_items();
    check(model_list.size() == BOUNDARY_DEPTH, "list full");

    send_event(L1ID_W'(100), 2, -1, 0);
    send_event(L1ID_W'(101), 0, -1, 0);
    send_event(L1ID_W'(102), 1, -1, 0);
    send_event(L1ID_W'(103), 0, -1, 0);
    // restart
    send_event(L1ID_W'(0), 0, -1, 0);
    send_event(L1ID_W'(1), 0, -1, 0);
    // a cut frame is not counted
    send_event(L1ID_W'(2), 1, 0, 0);
    // gap: lost
    send_event(L1ID_W'(7), 0, -1, 0);
    send_event(L1ID_W'(2), 0, -1, 0);
    // a frame out of order after the restart is lost too
    send_event(L1ID_W'(104), 0, -1, 0);
    wait_items();
    check(run_waiting && (run_first == L1ID_W'(100)) && (run_count == 4) && (run_second == 3),
          "run record");

    // one pop with items flowing back to back: the run needs its own entry
    for (int i = 0; i < 6; i++) send_event(L1ID_W'(3 + i), 0, -1, 0);
    reader_mode(1'b1, 100, 100);
    pop_budget = 1;
    wait_items();

    // later events come after the runs, the first with the flag
    drain();
    check(run_flag, "run-overflow flag pending");
    reader_mode(1'b1, 30, 80);
    for (int i = 0; i < 10; i++) send_event(L1ID_W'(200 + i), random_below(5), -1, 1);
    drain();
    check(!run_flag, "run-overflow flag taken");
    check(seen_run_overflow == 2, $sformatf("run overflows %0d", seen_run_overflow));
  endtask

  // The two counts of a run up to their limit
  task automatic test_run_limits();
    test_name = "run limits";
    reset_dut();
    reader_mode(1'b0);
    for (int i = 0; i < BOUNDARY_DEPTH; i++) send_event(L1ID_W'(i), 0, -1, 0);
    wait_items();

    // first count through the L1ID wrap, then one more
    for (int i = 0; i <= COUNT_LIMIT; i++) begin
      send(start_item(L1ID_W'(4000 + i)), 0);
      send(end_item(), 0);
      if (item_queue.size() > 64) wait_items();
    end
    wait_items();
    check(run_count == COUNT_LIMIT, $sformatf("first count %0d", run_count));

    // second count, then one more
    for (int i = 0; i <= COUNT_LIMIT; i++) begin
      send(start_item(L1ID_W'(i)), 0);
      send(end_item(), 0);
      if (item_queue.size() > 64) wait_items();
    end
    wait_items();
    check(run_second == COUNT_LIMIT, $sformatf("second count %0d", run_second));
    check(seen_run_overflow == 2, $sformatf("run overflows %0d", seen_run_overflow));
    drain();
  endtask

  // Single and double upsets in store words and list entries, and the recovery of lost words
  task automatic test_upsets();
    int start;
    test_name = "upsets";
    reset_dut();
    reader_mode(1'b0);
    for (int i = 0; i < 8; i++) send_event(L1ID_W'(i), 4 + i, -1, 1);
    wait_items();

    // entries 0 to 7 are the events in order
    start = int'(model_list[0].body.event_entry.start);
    flip_queue.push_back('{is_word: 1'b1, index: start + 2, bits: 1});
    start = int'(model_list[1].body.event_entry.start);
    flip_queue.push_back('{is_word: 1'b1, index: start + 3, bits: 2});
    start = int'(model_list[2].body.event_entry.start);
    flip_queue.push_back('{is_word: 1'b1, index: start, bits: 2});
    flip_queue.push_back('{is_word: 1'b0, index: 3, bits: 1});
    flip_queue.push_back('{is_word: 1'b0, index: 4, bits: 2});
    start = int'(model_list[5].body.event_entry.start);
    flip_queue.push_back('{is_word: 1'b1, index: start + 10, bits: 1});
    flip_queue.push_back('{is_word: 1'b0, index: 0, bits: 1});
    tick(2);

    // the words of entry 4 stay in use until the list empties with the reader idle
    reader_mode(1'b1, 50, 70);
    while (model_list.size() > 3) tick();
    reader_mode(1'b0);
    tick(40);
    check(words_used() > 0, "words in use while entries wait");
    drain();
    check(expect_store_errors == 3, $sformatf("store errors %0d", expect_store_errors));

    // an uncorrectable response and an uncorrectable head in one cycle are two errors
    reader_mode(1'b0);
    for (int i = 0; i < 3; i++) send_event(L1ID_W'(20 + i), 2, -1, 0);
    wait_items();
    start = int'(model_list[0].body.event_entry.start);
    flip_queue.push_back('{is_word: 1'b1, index: start, bits: 2});
    flip_queue.push_back('{is_word: 1'b0, index: 1, bits: 2});
    tick(2);
    reader_mode(1'b1, 100, 100);
    drain();
    check(expect_store_errors == 5, $sformatf("store errors %0d", expect_store_errors));
  endtask

  // Random traffic, reader pauses, full stretches and upsets
  task automatic test_random(input longint unsigned seed, input int events);
    int l1id = 0;
    test_name = $sformatf("random %0d", seed);
    random_state = seed;
    reset_dut();
    reader_mode(1'b1, 50, 60);
    for (int i = 0; i < events; i++) begin
      int hits;
      int phase = (i / 80) % 4;

      // stretches of small events fill the list, large ones the words
      hits = (phase == 1) ? random_below(3) : (phase == 2) ? random_below(140) : random_below(30);
      if (chance(3)) l1id = 0;
      else if (chance(3)) l1id += 1 + random_below(5);
      else l1id++;
      if (chance(10)) send_event(L1ID_W'(l1id), hits, random_below(hits + 1), 3);
      else send_event(L1ID_W'(l1id), hits, -1, (phase == 1) ? 0 : 3);

      if ((i % 80) == 0) reader_mode(1'b1, 10 + random_below(80), 20 + random_below(80));
      if ((i % 80) == 40 && (phase != 0)) reader_mode(1'b0);
      if ((i % 80) == 60) reader_mode(1'b1, 50, 60);

      // upsets in waiting entries only, past the one in hand
      if (chance(5) && (model_list.size() > 2)) begin
        int position = 1 + random_below(model_list.size() - 1);
        boundary_t entry = model_list[position];
        int bits = 1 + random_below(2);
        if (chance(50)) begin
          flip_queue.push_back('{is_word: 1'b0, index: position, bits: bits});
        end else if (!entry.run) begin
          int offset = random_below(int'(entry.body.event_entry.words));
          flip_queue.push_back('{is_word: 1'b1,
                               index: (int'(entry.body.event_entry.start) + offset) % STORE_DEPTH,
                               bits: bits});
        end
      end
      while (item_queue.size() > 40) tick();
    end
    drain();
  endtask

  // SEQUENCE
  initial begin
    longint unsigned seed;
    int events;
    reader_mode(1'b0);
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd7;
    if (!$value$plusargs("events=%d", events)) events = 1500;
    cycle_limit = FIXED_CYCLES + 2 * EVENT_CYCLES * events;
    model_reset();
    tick(8);

    test_basic();
    test_space_edges();
    test_rollback();
    test_runs();
    test_run_limits();
    test_upsets();
    test_random(seed, events);
    test_random(seed + 64'd1000, events);

    test_name = "edges";
    check(cover_admit_two > 0, "never admitted at two free words");
    check(cover_drop_one > 0, "never dropped at one free word");
    check(cover_drop_zero > 0, "never dropped at no free word");
    check(cover_hit_two > 0, "never stored a hit at two free words");
    check(cover_cut_one > 0, "never cut a hit at one free word");
    check(cover_list_full > 0, "never dropped for a full list");
    check(cover_list_run > 0, "never dropped for the entry of a waiting run");
    check(cover_join_first > 0, "never joined the first count");
    check(cover_join_second > 0, "never joined the second count");
    check(cover_lost > 0, "never lost a dropped event");
    check(cover_lost_at_limit > 0, "never lost at a count limit");
    check(cover_rollback > 0, "never rolled back");
    check(cover_recover > 0, "never recovered lost words");
    check(cover_flag_entry > 0, "never saw the run-overflow flag in an entry");
    check(cover_word_single > 0 && cover_word_double > 0, "word upsets not injected");
    check(cover_slot_single > 0 && cover_slot_double > 0, "entry upsets not injected");
    check(cover_wait_ready > 0, "a read never waited for the port");
    check(cover_error_pair > 0, "never two store errors in one cycle");

    $display("edges: admit %0d, drop %0d/%0d, hit %0d, cut %0d, list %0d/%0d, lost %0d",
             cover_admit_two, cover_drop_one, cover_drop_zero, cover_hit_two, cover_cut_one,
             cover_list_full, cover_list_run, cover_lost);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "event store test failed");
    $finish;
  end

endmodule
