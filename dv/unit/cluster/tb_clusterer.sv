// The store, the event list and the consumer are modelled here and act at the falling edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_clusterer;

  import fv_cluster_pkg::*;
  import fv_pkg::TMR_COPIES;
  import fv_pkg::LINK_W;
  import fv_pkg::L1ID_W;
  import fv_pkg::COLUMNS;
  import fv_pkg::ROWS;
  import fv_pkg::COLUMN_W;
  import fv_pkg::ROW_W;
  import fv_pkg::TOT_W;

  localparam int HALF_PERIOD = 6;
  localparam longint WATCHDOG_CYCLES = 1_000_000;
  localparam int READ_LATENCY = STORE_READ_LATENCY;

  // DUT SIGNALS
  logic                               clk;
  logic                               rst_n;
  logic            [  TMR_COPIES-1:0] rst_tmr_n;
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
  logic                               idle;
  logic                               out_valid;
  out_item_t                          out_item;
  logic                               out_ready;
  logic                               count_overfull;
  logic            [             3:0] count_cam_parity;
  logic                               count_claim_error;
  logic                               mismatch;

  fv_clusterer dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_rst_tmr_n        (rst_tmr_n),
      .i_tap_valid        (tap_valid),
      .i_tap_kind         (tap_kind),
      .i_tap_hit          (tap_hit),
      .i_tap_settings     (tap_settings),
      .o_read_valid       (read_valid),
      .o_read_address     (read_address),
      .i_read_ready       (read_ready),
      .i_response_valid   (response_valid),
      .i_response         (response),
      .i_head_valid       (head_valid),
      .i_head             (head),
      .o_head_pop         (head_pop),
      .o_release          (release_event),
      .o_release_words    (release_words),
      .o_idle             (idle),
      .o_out_valid        (out_valid),
      .o_out_item         (out_item),
      .i_out_ready        (out_ready),
      .o_count_overfull   (count_overfull),
      .o_count_cam_parity (count_cam_parity),
      .o_count_claim_error(count_claim_error),
      .o_mismatch         (mismatch)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  assign rst_tmr_n = {TMR_COPIES{rst_n}};

  // RANDOM NUMBERS
  longint unsigned random_state = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int below(input int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  int errors = 0;

  function automatic void error(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // EVENTS
  class tb_event;
    bit            run;
    bit            bad_head;
    bit            discard;  // rolled back on the tap, never committed
    header_t       header;
    settings_t     settings;
    corrected_hit_t          hits                                                  [$];
    store_end_t    finish;
    bit            run_overflow;
    bit            bad_start;
    int            bad_hit;  // index of an uncorrectable hit word, or -1
    bit            bad_end;
    run_boundary_t run_entry;
  endclass

  // REFERENCE
  // The clustering rules and the frame contents of the interface specification, written out
  // with none of the RTL's structure.
  class reference;
    out_item_t items           [$];
    int        releases        [$];
    int        overfull_events;

    function int pixel(input corrected_hit_t hit);
      return int'(hit.column) * ROWS + int'(hit.row);
    endfunction

    // true when a comes before b in the seed order
    function bit earlier(input corrected_hit_t a, input corrected_hit_t b);
      if (a.tot != b.tot) return a.tot > b.tot;
      if (pixel(a) != pixel(b)) return pixel(a) < pixel(b);
      return a.offset < b.offset;
    endfunction

    function void push_header(input header_t header);
      out_item_t item;
      item = '0;
      item.kind = OUT_HEADER;
      item.payload.header.header = header;
      items.push_back(item);
    endfunction

    function void push_trailer(input logic [LINK_W-1:0] status);
      out_item_t item;
      item = '0;
      item.kind = OUT_TRAILER;
      item.payload.trailer.status = status;
      items.push_back(item);
    endfunction

    function void push_record(input corrected_hit_t seed, input logic [MASK_W-1:0] mask, input int tot_sum,
                              input bit quality);
      out_item_t item;
      item = '0;
      item.kind = OUT_RECORD;
      item.payload.record.marker = 1'b1;
      item.payload.record.column = seed.column;
      item.payload.record.row = seed.row;
      item.payload.record.offset = seed.offset;
      item.payload.record.mask = mask;
      item.payload.record.time_ps = seed.time_ps;
      item.payload.record.tot_sum = TOT_SUM_W'((tot_sum > 1023) ? 1023 : tot_sum);
      item.payload.record.quality = quality;
      items.push_back(item);
    endfunction

    function void cluster(input corrected_hit_t hits[$], input int time_cut);
      int order  [ $];
      bit claimed[];
      claimed = new[hits.size()];
      // stable insertion sort
      foreach (hits[i]) begin
        int place;
        place = order.size();
        while ((place > 0) && earlier(hits[i], hits[order[place-1]])) place--;
        order.insert(place, i);
      end
      foreach (order[s]) begin
        corrected_hit_t seed;
        logic [MASK_W-1:0] mask;
        int tot_sum;
        bit quality;
        if (claimed[order[s]]) continue;
        seed = hits[order[s]];
        claimed[order[s]] = 1'b1;
        mask = '0;
        tot_sum = int'(seed.tot);
        quality = seed.flags.cal_fallback || seed.flags.coef_error;
        foreach (order[n]) begin
          corrected_hit_t other;
          int   dc;
          int   dr;
          int   dt;
          other = hits[order[n]];
          if (claimed[order[n]]) continue;
          dc = int'(other.column) - int'(seed.column);
          dr = int'(other.row) - int'(seed.row);
          dt = int'(other.time_ps) - int'(seed.time_ps);
          if ((dc < -1) || (dc > 1) || (dr < -1) || (dr > 1)) continue;
          if ((dc == 0) && (dr == 0)) continue;
          if (other.offset != seed.offset) continue;
          if ((dt > time_cut) || (-dt > time_cut)) continue;
          claimed[order[n]] = 1'b1;
          mask[mask_bit(dc, dr)] = 1'b1;
          tot_sum += int'(other.tot);
          quality |= other.flags.cal_fallback || other.flags.coef_error;
        end
        push_record(seed, mask, tot_sum, quality);
      end
    endfunction

    function int mask_bit(input int dc, input int dr);
      int position;
      position = (dc + 1) * 3 + (dr + 1);
      return (position > 4) ? position - 1 : position;
    endfunction

    function void add(input tb_event ev);
      logic [LINK_W-1:0] status;
      if (ev.discard) return;
      if (ev.bad_head) begin
        push_header('0);
        push_trailer(16'h8000);
        return;
      end
      if (ev.run) begin
        header_t header;
        status = '0;
        status[ROC_STATUS_W-1:0] = ev.run_entry.roc_status;
        status[FLAG_DROPPED] = 1'b1;
        for (int f = 0; f < int'(ev.run_entry.count) + int'(ev.run_entry.second_count); f++) begin
          header = '0;
          header.l1id = (f < int'(ev.run_entry.count)) ? ev.run_entry.first_l1id + L1ID_W'(f)
              : L1ID_W'(f - int'(ev.run_entry.count));
          push_header(header);
          push_trailer(status);
        end
        return;
      end
      push_header(ev.header);
      status = '0;
      status[ROC_STATUS_W-1:0] = ev.finish.roc_status;
      status[FLAG_INPUT_ERROR] = ev.finish.input_error;
      status[FLAG_TRUNCATED] = ev.finish.truncated;
      status[FLAG_OVERFULL] = (ev.hits.size() > CAM_ENTRIES);
      status[FLAG_DROPPED] = ev.run_overflow;
      status[FLAG_INTERNAL] = ev.bad_start || ev.bad_end || (ev.bad_hit >= 0);
      if (ev.settings.singles || (ev.hits.size() > CAM_ENTRIES)) begin
        foreach (ev.hits[i]) begin
          if (i == ev.bad_hit) continue;
          push_record(ev.hits[i], '0, int'(ev.hits[i].tot),
                      ev.hits[i].flags.cal_fallback || ev.hits[i].flags.coef_error);
        end
      end else begin
        corrected_hit_t kept[$];
        foreach (ev.hits[i]) if (i != ev.bad_hit) kept.push_back(ev.hits[i]);
        cluster(kept, int'(ev.settings.time_cut));
      end
      push_trailer(status);
      releases.push_back(ev.hits.size() + 2);
      if (ev.hits.size() > CAM_ENTRIES) overfull_events++;
    endfunction
  endclass

  reference expected = new();

  // EVENT GENERATION
  tb_event  script           [$];
  int       l1id_next = 0;

  function automatic corrected_hit_t random_hit(input int spread);
    corrected_hit_t hit;
    hit = '0;
    hit.column = COLUMN_W'(below(spread));
    hit.row = ROW_W'(below(spread));
    hit.offset = OFFSET_W'(below(3));
    hit.time_ps = TIME_W'(below(1200) - 600);
    hit.tot = TOT_W'(chance(5) ? 400 + below(112) : below(120));
    hit.flags.cal_fallback = chance(5);
    hit.flags.coef_error = chance(3);
    return hit;
  endfunction

  // Hits of one pixel and crossing are sent once by the readout chip.
  function automatic void add_hits(input tb_event ev, input int count, input int spread);
    bit used[int];
    while (ev.hits.size() < count) begin
      corrected_hit_t hit;
      int   key;
      hit = random_hit(spread);
      key = (int'(hit.column) * ROWS + int'(hit.row)) * 16 + int'(hit.offset);
      if ((count <= COLUMNS * ROWS) && used.exists(key)) continue;
      used[key] = 1'b1;
      ev.hits.push_back(hit);
    end
  endfunction

  function automatic tb_event new_event(input int count, input bit singles);
    tb_event ev;
    ev = new();
    ev.bad_hit = -1;
    ev.header = header_t'({next_random(), next_random()});
    ev.header.l1id = L1ID_W'(l1id_next);
    l1id_next++;
    ev.settings.singles = singles;
    ev.settings.correct = 1'b1;
    ev.settings.time_cut = TIME_CUT_W'(chance(50) ? 250 : below(700));
    ev.finish = '0;
    ev.finish.roc_status = ROC_STATUS_W'(chance(20) ? below(1024) : 0);
    ev.finish.hit_count = FRAME_COUNT_W'(count);
    ev.finish.input_error = chance(10);
    ev.finish.truncated = chance(10);
    ev.run_overflow = chance(10);
    add_hits(ev, count, (count > 40) ? 16 : 4 + below(4));
    return ev;
  endfunction

  function automatic void queue_event(input tb_event ev);
    script.push_back(ev);
    expected.add(ev);
  endfunction

  function automatic void queue_run(input int first, input int count, input int second_count);
    tb_event ev;
    ev = new();
    ev.run = 1'b1;
    ev.bad_hit = -1;
    ev.run_entry = '0;
    ev.run_entry.first_l1id = L1ID_W'(first);
    ev.run_entry.count = RUN_COUNT_W'(count);
    ev.run_entry.second_count = RUN_COUNT_W'(second_count);
    ev.run_entry.roc_status = ROC_STATUS_W'(below(1024));
    queue_event(ev);
  endfunction

  // Hits two pixels apart, on two crossings, so that no two of them cluster
  function automatic tb_event isolated_event(input int count);
    tb_event ev;
    ev = new_event(0, 1'b0);
    for (int h = 0; h < count; h++) begin
      corrected_hit_t hit;
      hit = random_hit(16);
      hit.column = COLUMN_W'((h % 8) * 2);
      hit.row = ROW_W'((h / 8) * 2 % 16);
      hit.offset = OFFSET_W'(h / 64);
      ev.hits.push_back(hit);
    end
    ev.finish.hit_count = FRAME_COUNT_W'(count);
    return ev;
  endfunction

  // Input cycles of a frame on the link: header, hits and trailer, three words each
  function automatic int link_cycles(input tb_event ev);
    return 3 * (ev.hits.size() + 2);
  endfunction

  // STORE MODEL
  store_data_t    memory                                                 [ STORE_DEPTH];
  bit             word_bad                                               [ STORE_DEPTH];
  int             write_pointer = 0;  // words written, not wrapped
  int             committed_pointer = 0;
  int             free_pointer = 0;
  boundary_head_t event_list                                             [           $];
  int             response_address                                       [READ_LATENCY];
  bit             response_pending                                       [READ_LATENCY];
  int             read_stall_percent = 20;
  int             out_ready_percent = 70;
  bit             framer_pace = 1'b0;  // take one item every third cycle
  int             pace_count = 0;
  bit             consumer_on = 1'b1;
  bit             link_pace = 1'b0;  // tap items spaced like input words at one per cycle
  int             link_gap = 0;  // cycles before the next START
  int             drops = 0;  // events that found no room when their header arrived
  int             backlog_worst = 0;  // store words in use
  int             mix_gap_cycles = 0;  // consumer ready, engine busy, no item
  bit             upset_expected = 1'b0;
  int             mismatch_cycles = 0;
  bit             lost_had_bank = 1'b0;

  // tap stream of the event being written
  tb_event        current;
  int             tap_step;  // 0: start, 1..hits: hit, hits+1: end
  int             tap_wait;
  int             event_start;

  function automatic store_data_t word_of(input word_kind_e kind,
                                          input logic [STORE_BODY_W-1:0] body);
    store_data_t data;
    data.kind = kind;
    data.body = body;
    return data;
  endfunction

  function automatic void write_word(input store_data_t data, input bit bad);
    if (write_pointer - free_pointer >= STORE_DEPTH) error("store model overwrote words in use");
    memory[write_pointer%STORE_DEPTH]   = data;
    word_bad[write_pointer%STORE_DEPTH] = bad;
    write_pointer++;
  endfunction

  // MONITOR STATE
  longint cycle = 0;
  int     items_seen = 0;
  int     releases_seen = 0;
  int     overfull_seen = 0;
  int     parity_seen = 0;
  int     claim_errors_seen = 0;
  int     gap_cycles = 0;
  int     store_loads = 0;  // banks given to the reader
  bit     gap_window = 1'b0;
  bit     gap_started = 1'b0;  // the first item of the window was taken

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // DRIVER AND MONITOR
  always @(negedge clk) begin
    bit write_cycle;
    if (rst_n) begin
      // TAP
      tap_valid = 1'b0;
      tap_kind = ITEM_START;
      tap_hit = '0;
      tap_settings = '0;
      write_cycle = 1'b0;
      if (link_gap != 0) link_gap--;
      if ((current == null) && (script.size() != 0) && (link_gap == 0)) begin
        if (script[0].run || (script[0].bad_head && script[0].hits.size() == 0)) begin
          // runs and lost runs enter the list with no tap
          if (event_list.size() < BOUNDARY_DEPTH) begin
            boundary_head_t entry;
            entry = '0;
            entry.entry.run = 1'b1;
            entry.entry.body.run_entry = script[0].run_entry;
            entry.uncorrectable = script[0].bad_head;
            event_list.push_back(entry);
            void'(script.pop_front());
          end
        end else if ((STORE_DEPTH - (write_pointer - free_pointer) >= script[0].hits.size() + 2)
                     && (event_list.size() < BOUNDARY_DEPTH)) begin
          current  = script.pop_front();
          tap_step = 0;
          tap_wait = 0;
        end else if (link_pace) begin
          // the real store would drop or truncate this frame, so it counts as a failure
          drops++;
          error($sformatf("no room for a frame of %0d hits: %0d words in use, %0d entries",
                          script[0].hits.size(), write_pointer - free_pointer,
                          event_list.size()));
          link_gap = 3;
        end
      end
      if ((current != null) && (tap_wait != 0)) begin
        tap_wait--;
      end else if (current != null) begin
        tap_valid   = 1'b1;
        write_cycle = 1'b1;
        if (tap_step == 0) begin
          tap_kind = ITEM_START;
          tap_settings = current.settings;
          event_start = write_pointer;
          write_word(word_of(WORD_START, STORE_BODY_W'(current.header)), current.bad_start);
          tap_wait = link_pace ? 2 : 1;
          tap_step++;
        end else if (tap_step < 0) begin
          tap_kind = ITEM_DISCARD;
          write_cycle = 1'b0;
          write_pointer = committed_pointer;
          current = null;
        end else if (tap_step <= current.hits.size()) begin
          tap_kind = ITEM_HIT;
          tap_hit  = current.hits[tap_step-1];
          write_word(word_of(WORD_HIT, STORE_BODY_W'(tap_hit)), (tap_step - 1) == current.bad_hit);
          tap_wait = 2;
          if (current.discard && (tap_step == current.hits.size())) begin
            tap_step = -1;
          end else begin
            tap_step++;
          end
        end else begin
          boundary_head_t entry;
          tap_kind = ITEM_END;
          if (current.bad_head && dut.u_allocator.tap.has_bank) lost_had_bank = 1'b1;
          write_word(word_of(WORD_END, STORE_BODY_W'(current.finish)), current.bad_end);
          committed_pointer = write_pointer;
          entry = '0;
          entry.entry.run = 1'b0;
          entry.entry.body.event_entry.start = STORE_ADDR_W'(event_start);
          entry.entry.body.event_entry.words = STORE_PTR_W'(write_pointer - event_start);
          entry.entry.body.event_entry.singles = current.settings.singles;
          entry.entry.body.event_entry.time_cut = current.settings.time_cut;
          entry.entry.body.event_entry.run_overflow = current.run_overflow;
          entry.uncorrectable = current.bad_head;
          event_list.push_back(entry);
          tap_wait = 2;
          if (link_pace) link_gap = 3;
          current = null;
        end
      end

      // READ PORT, EVENT LIST, CONSUMER
      read_ready = !write_cycle && !chance(read_stall_percent);
      response_valid = response_pending[READ_LATENCY-1];
      response = '0;
      if (response_valid) begin
        response.data = memory[response_address[READ_LATENCY-1]];
        response.uncorrectable = word_bad[response_address[READ_LATENCY-1]];
      end
      head_valid = (event_list.size() != 0);
      head = head_valid ? event_list[0] : '0;
      if (framer_pace) begin
        out_ready = consumer_on && (pace_count == 0);
      end else begin
        out_ready = consumer_on && chance(out_ready_percent);
      end

      #1;

      // READ PIPELINE
      for (int stage = READ_LATENCY - 1; stage > 0; stage--) begin
        response_pending[stage] = response_pending[stage-1];
        response_address[stage] = response_address[stage-1];
      end
      response_pending[0] = read_valid && read_ready;
      response_address[0] = int'(read_address);

      // Recovery of words lost with an uncorrectable entry. The store decides it on the list as it
      // stands before a pop in the same cycle.
      if ((event_list.size() == 0) && idle && (current == null)) free_pointer = committed_pointer;

      if (head_pop) begin
        if (!head_valid) error("head popped from an empty event list");
        else void'(event_list.pop_front());
      end

      if (release_event) begin
        if (expected.releases.size() == 0) begin
          error("release with no event expected");
        end else begin
          int words;
          words = expected.releases.pop_front();
          if (int'(release_words) != words) begin
            error($sformatf("release of %0d words, expected %0d", release_words, words));
          end
          free_pointer += int'(release_words);
        end
        releases_seen++;
      end


      // OUTPUT
      if (framer_pace) begin
        if (out_ready && out_valid) begin
          pace_count  = 2;
          gap_started = gap_window;
        end else if (pace_count != 0) begin
          pace_count--;
        end else if (gap_window && gap_started) begin
          gap_cycles++;
        end
      end
      if (out_valid && out_ready) begin
        if (expected.items.size() == 0) begin
          error($sformatf("unexpected item %p", out_item));
        end else begin
          out_item_t want;
          want = expected.items.pop_front();
          if (out_item !== want) begin
            error($sformatf(
                  "item %0d: got kind %0d payload %h, expected kind %0d payload %h",
                  items_seen,
                  out_item.kind,
                  out_item.payload,
                  want.kind,
                  want.payload
                  ));
          end
        end
        items_seen++;
      end

      if (dut.u_allocator.fetch_taken != 0) store_loads++;
      if (write_pointer - free_pointer > backlog_worst) backlog_worst = write_pointer - free_pointer;
      if (framer_pace && out_ready && !out_valid
          && ((event_list.size() != 0) || !idle)) begin
        mix_gap_cycles++;
      end
      if (mismatch) mismatch_cycles++;
      if (count_overfull) overfull_seen++;
      parity_seen += int'(count_cam_parity);
      if (count_claim_error) claim_errors_seen++;
      if (mismatch && !upset_expected) error("copy mismatch without an upset");
    end
  end

  // Generate indices must be constant in a hierarchical name.
  task automatic flip_bank_bit(input int bank, input int copy, input int index);
    case (bank)
      0: dut.u_allocator.g_bank[0].u_state.copy_r[copy][index] =
          ~dut.u_allocator.g_bank[0].u_state.copy_r[copy][index];
      1: dut.u_allocator.g_bank[1].u_state.copy_r[copy][index] =
          ~dut.u_allocator.g_bank[1].u_state.copy_r[copy][index];
      default: dut.u_allocator.g_bank[2].u_state.copy_r[copy][index] =
          ~dut.u_allocator.g_bank[2].u_state.copy_r[copy][index];
    endcase
  endtask

  task automatic flip_queue_bit(input int slot, input int index);
    dut.u_allocator.u_queue.memory[slot][index] = ~dut.u_allocator.u_queue.memory[slot][index];
  endtask

  // SCENARIO CONTROL
  task automatic wait_drained(input string name);
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      if ((script.size() == 0) && (current == null) && (event_list.size() == 0) && idle
          && (expected.items.size() == 0) && !out_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    $display("%s: %0d items so far, %0d errors", name, items_seen, errors);
  endtask

  // Waits until this many banks are loaded from the store and this many are free
  task automatic wait_banks(input int store_loaded, input int free);
    forever begin
      int loaded_now;
      int free_now;
      @(posedge clk);
      loaded_now = 0;
      free_now = 0;
      for (int b = 0; b < CAM_BANKS; b++) begin
        if (dut.u_allocator.bank_r[b].state == 4) loaded_now++;
        if (dut.u_allocator.bank_r[b].state == 0) free_now++;
      end
      if ((loaded_now == store_loaded) && (free_now == free)) break;
    end
  endtask

  task automatic stall_consumer(input int cycles);
    consumer_on = 1'b0;
    repeat (cycles) @(posedge clk);
    consumer_on = 1'b1;
  endtask

  int passed = 0;
  int failed = 0;

  task automatic check_case(input string name, input int errors_before);
    if (errors == errors_before) passed++;
    else failed++;
    $display("case %s: %s", name, (errors == errors_before) ? "pass" : "FAIL");
  endtask

  initial begin
    int before_errors;
    tb_event ev;
    rst_n = 1'b0;
    tap_valid = 1'b0;
    tap_kind = ITEM_START;
    tap_hit = '0;
    tap_settings = '0;
    read_ready = 1'b0;
    response_valid = 1'b0;
    response = '0;
    head_valid = 1'b0;
    head = '0;
    out_ready = 1'b0;
    current = null;
    foreach (response_pending[i]) response_pending[i] = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // cluster mode, banks loaded from the tap
    before_errors = errors;
    for (int e = 0; e < 30; e++) queue_event(new_event(below(40), 1'b0));
    wait_drained("cluster mode from the tap");
    check_case("cluster mode from the tap", before_errors);

    // No free bank: the consumer stops while clustered events arrive, so later ones are loaded
    // from the store.
    before_errors = errors;
    for (int e = 0; e < 12; e++) queue_event(new_event(5 + below(60), 1'b0));
    stall_consumer(3000);
    wait_drained("events loaded from the store");
    $display("banks loaded from the store: %0d", store_loads);
    if (store_loads == 0) error("no event was loaded from the store");
    check_case("events loaded from the store", before_errors);

    // singles mode
    before_errors = errors;
    for (int e = 0; e < 10; e++) queue_event(new_event(below(30), 1'b1));
    wait_drained("singles mode");
    check_case("singles mode", before_errors);

    // overfull events
    before_errors = errors;
    queue_event(new_event(128, 1'b0));
    queue_event(new_event(129, 1'b0));
    queue_event(new_event(3, 1'b0));
    queue_event(new_event(200, 1'b0));
    queue_event(new_event(129, 1'b1));
    wait_drained("overfull events");
    check_case("overfull events of 129 and 200 hits", before_errors);

    // dropped runs
    before_errors = errors;
    queue_event(new_event(4, 1'b0));
    queue_run(4090, 9, 0);
    queue_run(4093, 3, 4);
    queue_event(new_event(6, 1'b0));
    queue_run(100, 1, 0);
    // The store never places a run with an empty first part, but the reader must not hang on one.
    queue_run(200, 0, 3);
    queue_run(300, 0, 0);
    queue_event(new_event(2, 1'b0));
    wait_drained("dropped runs");
    check_case("dropped runs with and without a first or second count", before_errors);

    // uncorrectable store words
    before_errors = errors;
    ev = new_event(5, 1'b0);
    ev.bad_start = 1'b1;
    queue_event(ev);
    ev = new_event(8, 1'b1);
    ev.bad_hit = 3;
    queue_event(ev);
    ev = new_event(140, 1'b0);
    ev.bad_hit = 100;
    queue_event(ev);
    ev = new_event(7, 1'b0);
    ev.bad_end = 1'b1;
    queue_event(ev);
    wait_drained("uncorrectable words");
    check_case("uncorrectable start, hit and end words", before_errors);

    // uncorrectable heads: a lost event leaves its queue entry behind, a lost run does not
    before_errors = errors;
    queue_event(new_event(10, 1'b0));
    ev = new_event(12, 1'b0);
    ev.bad_head = 1'b1;
    queue_event(ev);
    queue_event(new_event(10, 1'b0));
    ev = new();
    ev.run = 1'b1;
    ev.bad_head = 1'b1;
    ev.bad_hit = -1;
    ev.run_entry = '0;
    ev.run_entry.count = 3;
    queue_event(ev);
    queue_event(new_event(9, 1'b0));
    wait_drained("uncorrectable heads");
    check_case("uncorrectable head", before_errors);

    // The same lost entries behind a full output FIFO, so their frames wait for room. The
    // consumer takes an item every third cycle, so the FIFO stays full.
    before_errors = errors;
    framer_pace = 1'b1;
    for (int k = 0; k < 4; k++) queue_event(new_event(20, 1'b1));
    ev = new_event(12, 1'b0);
    ev.bad_head = 1'b1;
    queue_event(ev);
    ev = new();
    ev.run = 1'b1;
    ev.bad_head = 1'b1;
    ev.bad_hit = -1;
    ev.run_entry = '0;
    ev.run_entry.count = 2;
    queue_event(ev);
    queue_event(new_event(5, 1'b1));
    stall_consumer(1500);
    wait_drained("uncorrectable heads behind a full FIFO");
    framer_pace = 1'b0;
    check_case("uncorrectable heads behind a full FIFO", before_errors);

    // discarded events on the tap
    before_errors = errors;
    queue_event(new_event(6, 1'b0));
    ev = new_event(9, 1'b0);
    ev.discard = 1'b1;
    queue_event(ev);
    queue_event(new_event(6, 1'b0));
    wait_drained("discarded events");
    check_case("discarded events", before_errors);

    // The reader's event takes a waiting bank loaded from the store. Two small events are loaded
    // from the store while the reader works through a single-hit event, then a new event on the
    // tap evicts the smaller one, so the reader finds no free bank when it gets there.
    before_errors = errors;
    consumer_on = 1'b0;
    for (int k = 0; k < 3; k++) queue_event(isolated_event(100));
    queue_event(new_event(128, 1'b1));
    queue_event(new_event(5, 1'b0));
    queue_event(new_event(8, 1'b0));
    wait ((script.size() == 0) && (current == null));
    consumer_on = 1'b1;
    wait_banks(2, 1);
    consumer_on = 1'b0;
    queue_event(isolated_event(100));
    queue_event(new_event(30, 1'b0));
    wait ((script.size() == 0) && (current == null));
    repeat (20) @(posedge clk);
    consumer_on = 1'b1;
    wait_drained("store-loaded bank evicted for the reader");
    check_case("store-loaded bank evicted for the reader", before_errors);

    // random mix
    before_errors = errors;
    for (int e = 0; e < 150; e++) begin
      case (below(
          10
      ))
        0: queue_event(new_event(below(5), 1'b1));
        1: queue_run(below(4096), 1 + below(3), below(2));
        2: queue_event(new_event(100 + below(60), 1'b0));
        default: queue_event(new_event(below(50), 1'b0));
      endcase
      if (chance(3)) stall_consumer(200);
    end
    wait_drained("random mix");
    check_case("random mix", before_errors);

    // Back-to-back header-only events with the consumer paced like the framer. The list is
    // filled first, so the gaps count only the clusterer.
    before_errors = errors;
    read_stall_percent = 0;
    consumer_on = 1'b0;
    for (int e = 0; e < 48; e++) queue_event(new_event(0, 1'b0));
    while (script.size() != 0 || current != null) @(posedge clk);
    repeat (20) @(posedge clk);
    framer_pace = 1'b1;
    gap_cycles  = 0;
    gap_window  = 1'b1;
    consumer_on = 1'b1;
    while (expected.items.size() != 0) @(posedge clk);
    gap_window = 1'b0;
    $display("header-only frames: %0d gap cycles at the consumer", gap_cycles);
    if (gap_cycles != 0) error("gaps between back-to-back header-only frames");
    wait_drained("header-only frames");
    check_case("back-to-back header-only events", before_errors);

    // Alternating 100-hit frames of isolated hits and short frames at the input rate, counted
    // from the first item on
    for (int backlog = 0; backlog < 2; backlog++) begin
      before_errors = errors;
      consumer_on = (backlog == 0);
      framer_pace = 1'b1;
      gap_started = 1'b0;
      gap_cycles = 0;
      gap_window = 1'b1;
      for (int e = 0; e < 12; e++) begin
        ev = new_event(0, 1'b0);
        ev.hits.delete();
        for (int h = 0; h < 100; h++) begin
          corrected_hit_t hit;
          hit = random_hit(16);
          hit.column = COLUMN_W'((h % 8) * 2);
          hit.row = ROW_W'((h / 8) * 2 % 16);
          hit.offset = OFFSET_W'(h / 64);
          ev.hits.push_back(hit);
        end
        queue_event(ev);
        queue_event(new_event(e % 2, 1'b0));
      end
      // The second pass starts the consumer on a backlog, so most events find no free bank.
      while (script.size() > 18) @(posedge clk);
      consumer_on = 1'b1;
      while (expected.items.size() != 0) @(posedge clk);
      gap_window = 1'b0;
      if (backlog == 0) begin
        $display("alternating 100-hit and short frames: %0d gap cycles at the consumer",
                 gap_cycles);
      end else begin
        $display("the same after a backlog: %0d gap cycles at the consumer", gap_cycles);
      end
      wait_drained("alternating frames");
      check_case("alternating 100-hit and short frames", before_errors);
    end
    framer_pace = 1'b0;
    read_stall_percent = 20;

    // THROUGHPUT MIXES
    // Frames arrive at one input word per cycle and the consumer takes an item every third
    // cycle, as the framer does, so each mix has no slack beyond what its clusters save.
    read_stall_percent = 0;
    framer_pace = 1'b1;
    link_pace = 1'b1;
    for (int mix = 0; mix < 7; mix++) begin
      string name;
      int    input_cycles;
      int    period;
      longint start_cycle;
      before_errors = errors;
      drops = 0;
      backlog_worst = 0;
      mix_gap_cycles = 0;
      input_cycles = 0;
      period = 0;
      case (mix)
        0: name = "100 isolated and header-only alternating";
        1: name = "128, 1, 1, 128 repeated";
        2: name = "128, 2, 2, 128 repeated";
        3: name = "128 then 40 one-hit frames";
        4: name = "random sizes 0 to 128";
        5: name = "all 128";
        default: name = "all one-hit";
      endcase
      start_cycle = cycle;
      while (input_cycles < 20_000) begin
        case (mix)
          0: ev = (period % 2 == 0) ? isolated_event(100) : new_event(0, 1'b0);
          1: ev = ((period % 4 == 0) || (period % 4 == 3)) ? isolated_event(128)
                 : new_event(1, 1'b0);
          2: ev = ((period % 4 == 0) || (period % 4 == 3)) ? isolated_event(128)
                 : new_event(2, 1'b0);
          3: ev = (period % 41 == 0) ? isolated_event(128) : new_event(1, 1'b0);
          4: ev = new_event(below(129), 1'b0);
          5: ev = isolated_event(128);
          default: ev = new_event(1, 1'b0);
        endcase
        input_cycles += link_cycles(ev);
        queue_event(ev);
        period++;
      end
      wait_drained(name);
      $display("mix %s: %0d frames in %0d cycles, worst backlog %0d store words, %0d gap cycles",
               name, period, cycle - start_cycle, backlog_worst, mix_gap_cycles);
      if (drops != 0) error($sformatf("%0d frames found no room", drops));
      check_case(name, before_errors);
    end
    link_pace = 1'b0;

    // HANG CASES
    // The first pass keeps the consumer ready, the second stops it for 40 us with the same
    // traffic and then lets it run.
    for (int pass = 0; pass < 2; pass++) begin
      before_errors = errors;
      queue_event(isolated_event(128));
      for (int e = 0; e < 40; e++) queue_event(new_event(1, 1'b0));
      for (int e = 0; e < 20; e++) begin
        queue_event(chance(30) ? isolated_event(128) : new_event(below(40), 1'b0));
      end
      if (pass == 1) stall_consumer(3200);
      wait_drained("128-hit frame and one-hit frames");
      check_case((pass == 0) ? "128 then 40 one-hit frames, no hang"
                 : "the same with the consumer stopped for 40 us", before_errors);
    end
    framer_pace = 1'b0;
    read_stall_percent = 20;

    // UPSETS
    // An uncorrectable head of an event that holds a bank: the bank is freed once the reader
    // passes the event.
    before_errors = errors;
    lost_had_bank = 1'b0;
    queue_event(new_event(6, 1'b0));
    ev = new_event(12, 1'b0);
    ev.bad_head = 1'b1;
    queue_event(ev);
    for (int e = 0; e < 4; e++) queue_event(new_event(3 + below(20), 1'b0));
    wait_drained("lost event with a bank");
    if (!lost_had_bank) error("the lost event had no bank, the case tests nothing");
    for (int b = 0; b < CAM_BANKS; b++) begin
      if (dut.u_allocator.bank_r[b].state != 0) error($sformatf("bank %0d not freed", b));
    end
    check_case("uncorrectable head of an event with a bank", before_errors);

    // An uncorrectable hit word of a cluster-mode event that the look-ahead loader reads from the
    // store: each bank holds a 128-hit event when its first hit arrives, so it gets none.
    before_errors = errors;
    for (int e = 0; e < CAM_BANKS; e++) queue_event(isolated_event(128));
    ev = new_event(20, 1'b0);
    ev.bad_hit = 5;
    queue_event(ev);
    stall_consumer(6000);
    wait_drained("uncorrectable hit read by the loader");
    check_case("uncorrectable hit word of an event loaded from the store", before_errors);

    // Tag upsets while banks wait: one copy is outvoted, a tag changed in every copy makes the
    // reader load the event again.
    for (int copies = 1; copies <= 3; copies += 2) begin
      int flipped;
      before_errors = errors;
      consumer_on = 1'b0;
      for (int e = 0; e < 8; e++) queue_event(new_event(20 + below(20), 1'b0));
      while ((script.size() != 0) || (current != null)) @(posedge clk);
      repeat (10) @(posedge clk);
      @(negedge clk);
      upset_expected = 1'b1;
      mismatch_cycles = 0;
      flipped = 0;
      for (int b = 0; b < CAM_BANKS; b++) begin
        if (dut.u_allocator.bank_r[b].state == 2) begin  // loaded from the tap
          int index;
          index = 1 + CAM_COUNT_W + below(STORE_ADDR_W);
          for (int k = 0; k < copies; k++) flip_bank_bit(b, k, index);
          flipped++;
        end
      end
      repeat (3) @(posedge clk);
      upset_expected = 1'b0;
      if (flipped == 0) error("no waiting bank to upset");
      if ((copies == 1) && (mismatch_cycles == 0)) error("copy upset without a mismatch");
      if ((copies == 3) && (mismatch_cycles != 0)) error("mismatch after an upset of every copy");
      consumer_on = 1'b1;
      wait_drained("bank tag upsets");
      check_case((copies == 1) ? "flipped bank tag copy" : "bank tag flipped in every copy",
                 before_errors);
    end

    // Upsets of look-ahead queue entries: a wrong start or hit count must not reach a frame.
    before_errors = errors;
    consumer_on = 1'b0;
    for (int e = 0; e < 10; e++) queue_event(new_event(20 + below(20), 1'b0));
    while ((script.size() != 0) || (current != null)) @(posedge clk);
    repeat (10) @(posedge clk);
    @(negedge clk);
    begin
      int scan;
      int write;
      int entries;
      scan = int'(dut.u_allocator.control_r.queue_scan);
      write = int'(dut.u_allocator.control_r.queue_write);
      entries = (write - scan + 128) % 128;
      $display("look-ahead entries waiting: %0d", entries);
      if (entries < 3) error("too few queue entries to upset");
      for (int i = 0; i < entries; i++) begin
        int slot;
        int index;
        slot = (scan + i) % 64;
        // start for the even ones, hit count for the odd ones
        index = (i % 2 == 0) ? 1 + CAM_COUNT_W + below(STORE_ADDR_W) : 1 + below(CAM_COUNT_W);
        flip_queue_bit(slot, index);
      end
    end
    consumer_on = 1'b1;
    wait_drained("queue entry upsets");
    check_case("flipped look-ahead queue entries", before_errors);

    // totals
    if (expected.releases.size() != 0) error("events not released");
    if (overfull_seen != expected.overfull_events) begin
      error($sformatf("%0d overfull counts, expected %0d", overfull_seen, expected.overfull_events
            ));
    end
    if (parity_seen != 0) error("parity failures counted without an upset");
    if (claim_errors_seen != 0) error("claim errors counted without an upset");

    $display("%0d items, %0d releases, %0d overfull, %0d cycles", items_seen, releases_seen,
             overfull_seen, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if ((errors != 0) || (failed != 0)) $fatal(1, "tb_clusterer: %0d errors", errors);
    $display("tb_clusterer: PASS");
    $finish;
  end

endmodule
