// The driver and the monitor work at opposite clock edges and use blocking assignments.
/* verilator lint_off BLKSEQ */
// Integer locals and whole head structures are used in part.
/* verilator lint_off UNUSEDSIGNAL */
module tb_builder;

  import fv_pkg::*;

  localparam longint unsigned SEED = 64'h5EED_B17D_0000_0001;
  localparam int HALF_PERIOD = 6;
  localparam int TEST_TIMEOUT = 400_000;
  localparam int HEADER_LATENCY_LIMIT = 64;
  localparam int SLOT_MODULUS = 1 << TRIGGER_SLOT_W;
  localparam int FRAME_STATE_W = 3;
  localparam logic [FRAME_STATE_W-1:0] FRAME_STATE_UNUSED = 3'd7;

  // A scenario may run for BUDGET_BASE_CYCLES plus BUDGET_FRAME_CYCLES for each frame it adds.
  // That covers the slowest rate, the slowest writes and the longest waits of every scenario with
  // a margin, so a run that passes it has stopped making progress.
  localparam longint BUDGET_BASE_CYCLES = 20_000;
  localparam longint BUDGET_FRAME_CYCLES = 1_000;

  // DUT SIGNALS
  logic                           clk;
  logic                           rst_n;
  logic          [TMR_COPIES-1:0] rst_tmr_n;
  logic          [TMR_COPIES-1:0] release_tmr_n;  // one cycle ahead of rst_tmr_n
  config_t                        cfg;
  logic          [ QUADRANTS-1:0] event_valid;
  event_word_t   [ QUADRANTS-1:0] event_word;
  logic          [ QUADRANTS-1:0] event_pop;
  trigger_head_t                  head;
  logic                           head_pop;
  logic                           link_reset;
  logic          [    LINK_W-1:0] link_word;
  logic                           link_valid;
  count_steps_t                   count_steps;

  fv_event_builder dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rst_tmr_n    (rst_tmr_n),
      .i_release_tmr_n(release_tmr_n),
      .i_config       (cfg),
      .i_event_valid  (event_valid),
      .i_event_word   (event_word),
      .o_event_pop    (event_pop),
      .i_head         (head),
      .o_head_pop     (head_pop),
      .i_link_reset   (link_reset),
      .o_link_word    (link_word),
      .o_link_valid   (link_valid),
      .o_count_steps  (count_steps)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  assign rst_tmr_n = {TMR_COPIES{rst_n}};

  // ENCODERS
  logic [EVENT_DATA_W-1:0] write_data     [QUADRANTS];
  logic [EVENT_DATA_W-1:0] write_data_flip[QUADRANTS];
  logic [EVENT_CODE_W-1:0] write_code     [QUADRANTS];
  logic [EVENT_CODE_W-1:0] write_code_flip[QUADRANTS];

  for (genvar q = 0; q < QUADRANTS; q++) begin : g_encoder
    fv_secded_enc #(
        .DATA_W(EVENT_DATA_W)
    ) u_encoder (
        .i_data(write_data[q]),
        .o_code(write_code[q])
    );

    assign event_word[q] = {write_data[q] ^ write_data_flip[q], write_code[q] ^ write_code_flip[q]};
  end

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

  function automatic bit chance(input int percent_tenths);
    return below(1000) < percent_tenths;
  endfunction

  // REFERENCE CRC, byte table
  logic [15:0] crc_table[256];

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      logic [15:0] remainder;
      remainder = 16'(value) << 8;
      for (int step = 0; step < 8; step++) begin
        remainder = remainder[15] ? ((remainder << 1) ^ 16'h1021) : (remainder << 1);
      end
      crc_table[value] = remainder;
    end
  endfunction

  function automatic logic [15:0] crc_byte(input logic [15:0] crc, input logic [7:0] value);
    return (crc << 8) ^ crc_table[crc[15:8]^value];
  endfunction

  function automatic logic [15:0] crc_words(input logic [15:0] words[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (words[i]) begin
      crc = crc_byte(crc, words[i][15:8]);
      crc = crc_byte(crc, words[i][7:0]);
    end
    return crc;
  endfunction

  // SCOREBOARD TYPES
  typedef struct {
    bit                      marker;
    logic [HIT_W-1:0]        payload;
    int                      errors;
    logic [EVENT_DATA_W-1:0] data_flip;
    logic [EVENT_CODE_W-1:0] code_flip;
  } tb_word_t;

  typedef struct {
    trigger_head_t head;
    longint        close_cycle;
    int            frames_left;
    int            id;
  } tb_head_t;

  typedef struct {
    bit                record;
    int                head_id;
    trigger_head_t     head;
    logic [L1ID_W-1:0] l1id;
    bit                resend;
  } tb_frame_t;

  typedef struct {
    logic [HIT_W-1:0] payload;
    int               flips;
    bit               late;     // flipped after the first word was sent
    logic [HIT_W-1:0] sent;     // what a late double flip leaves on the link
  } tb_hold_fault_t;

  tb_word_t write_queue[QUADRANTS][$];
  tb_word_t model_queue[QUADRANTS][$];
  tb_head_t head_queue[$];
  tb_frame_t expected_queue[$];
  tb_hold_fault_t hold_faults[$];

  // TEST STATE
  longint cycle;
  int errors;
  int tests_passed;
  int tests_failed;
  string test_name;

  int credit[QUADRANTS];
  int min_credit[QUADRANTS];
  int words_written[QUADRANTS];
  int words_popped[QUADRANTS];
  int next_head_id;
  int next_slot;
  logic [L1ID_W-1:0] next_l1id;

  // traffic settings
  int write_percent;  // chance per cycle that a waiting word is written
  int max_hits;  // per quadrant and trigger
  int status_tenths;  // marker status flag chance
  int single_error_tenths;
  int double_error_tenths;
  int drop_marker_tenths;
  int stale_marker_tenths;
  int record_tenths;
  int expired_tenths;
  logic [QUADRANTS-1:0] expired_quadrants;  // quadrants that give up the next trigger
  int entry_error_tenths;
  int close_delay_max;
  int trigger_gap_max;
  int link_reset_per_mille;  // random link resets, per 1000 cycles
  bit head_lag;  // the head is shown one cycle late
  bit check_gaps;  // every slot gap equals the configured rate

  // driver requests
  typedef enum int {
    STATE_UPSET_NONE,
    STATE_UPSET_IDLE,  // with no head shown and the link idle
    STATE_UPSET_FRAME  // in a frame body
  } state_upset_e;

  bit reset_request;
  bit release_request;
  bit link_reset_request;
  bit upset_request;
  state_upset_e state_upset_request;
  int hold_flip_request;  // bits to flip in the next held hit
  bit hold_flip_late;  // flip it after its first word
  logic [RATE_W-1:0] rate_request;
  bit rate_change_request;

  // counts, model side and DUT side
  int model_corrected;
  int model_uncorrectable;
  int model_mismatch;
  int frames_received;
  int link_resets_issued;
  int upsets_injected;
  int aborted_frames;
  int resent_frames;
  int fills_seen;
  int frame_fills;
  int hold_singles;
  int hold_doubles;
  int hold_late;
  int expired_head_frames;
  logic [LINK_W-1:0] last_trailer_status;
  logic [EVENT_WORD_W-1:0] hold_flipped_word;
  int dut_steps[COUNTERS];
  int state_upsets;
  int recoveries_seen;
  int recovery_stage;  // 1 until the next edge, 2 until the next word
  bit assertions_resume;

  // cycle watchdog
  longint test_start_cycle;
  longint cycle_budget;

  // parser
  typedef enum int {
    PARSE_BETWEEN,
    PARSE_HEADER,
    PARSE_BODY,
    PARSE_HIT,
    PARSE_TRAILER
  } parse_state_e;

  parse_state_e              parse_state;
  int                        parse_index;
  int                        sync_remaining;
  int                        idle_run;
  longint                    last_valid_cycle;
  logic         [      15:0] frame_words      [$];
  logic         [ HIT_W-1:0] frame_hits       [$];
  logic         [ HIT_W-1:0] hit_assembly;
  int                        frame_gaps       [$];
  logic         [RATE_W-1:0] rate_sampled;
  logic         [RATE_W-1:0] frame_rate;
  logic         [LINK_W-1:0] previous_word;

  // header latency probe
  bit                        latency_armed;
  int                        latency_head_id;
  longint                    latency_start;
  int                        latency_measured;

  function automatic void error(input string message);
    errors++;
    if (errors < 40) $display("[%0d] %s: ERROR %s", cycle, test_name, message);
  endfunction

  function automatic int slot_period(input logic [RATE_W-1:0] rate);
    case (rate)
      2'd0: return 4;
      2'd1: return 2;
      default: return 1;
    endcase
  endfunction

  // ENTRY GENERATION
  function automatic tb_word_t make_word(input bit marker, input logic [HIT_W-1:0] payload);
    tb_word_t word;
    int first_bit;
    int second_bit;
    logic [EVENT_WORD_W-1:0] flips;
    word.marker = marker;
    word.payload = payload;
    word.errors = 0;
    flips = '0;
    if (chance(double_error_tenths)) begin
      first_bit = below(EVENT_WORD_W);
      second_bit = (first_bit + 1 + below(EVENT_WORD_W - 1)) % EVENT_WORD_W;
      flips[first_bit] = 1'b1;
      flips[second_bit] = 1'b1;
      word.errors = 2;
    end else if (chance(single_error_tenths)) begin
      flips[below(EVENT_WORD_W)] = 1'b1;
      word.errors = 1;
    end
    word.data_flip = flips[EVENT_WORD_W-1:EVENT_CODE_W];
    word.code_flip = flips[EVENT_CODE_W-1:0];
    return word;
  endfunction

  function automatic void push_word(input int q, input tb_word_t word);
    write_queue[q].push_back(word);
    model_queue[q].push_back(word);
  endfunction

  function automatic logic [HIT_W-1:0] random_hit();
    return HIT_W'({next_random(), next_random()});
  endfunction

  function automatic logic [HIT_W-1:0] marker_payload(input int slot, input int hits,
                                                      input logic [QUADRANT_STATUS_W-1:0] status);
    end_marker_t marker;
    marker = '0;
    marker.slot = TRIGGER_SLOT_W'(slot);
    marker.hits = QUADRANT_HITS_W'(hits);
    marker.status = quadrant_status_t'(status);
    return marker;
  endfunction

  function automatic logic [QUADRANT_STATUS_W-1:0] random_marker_status();
    logic [QUADRANT_STATUS_W-1:0] status;
    status = '0;
    if (chance(status_tenths)) status[below(QUADRANT_STATUS_W)] = 1'b1;
    if (chance(status_tenths / 4)) status[below(QUADRANT_STATUS_W)] = 1'b1;
    return status;
  endfunction

  function automatic void add_head(input trigger_head_t fields, input int frames);
    tb_head_t entry;
    entry.head = fields;
    entry.head.valid = 1'b1;
    entry.head.closed = 1'b0;
    entry.head.slot = TRIGGER_SLOT_W'(next_slot);
    entry.close_cycle = cycle + longint'(below(close_delay_max + 1));
    entry.frames_left = frames;
    entry.id = next_head_id;
    head_queue.push_back(entry);
    if (frames > 1) cycle_budget += BUDGET_FRAME_CYCLES * longint'(frames);
    else cycle_budget += BUDGET_FRAME_CYCLES;
    next_slot = (next_slot + 1) % SLOT_MODULUS;
    next_head_id++;
  endfunction

  // One trigger, its quadrant words and its expected frame; anomalies only when allowed.
  function automatic void add_trigger(input bit anomalies);
    trigger_head_t fields;
    tb_frame_t frame;
    int slot;
    bit engines_saw_entry_error;
    fields = '0;
    fields.trigger_type = 2'(below(3));
    fields.l1id = next_l1id;
    fields.bcid = BCID_W'(below(1 << BCID_W));
    fields.tag = TAG_W'(below(1 << TAG_W));
    fields.window_before = WINDOW_W'(below(8));
    fields.window_after = WINDOW_W'(below(8));
    fields.expired = chance(expired_tenths);
    fields.entry_error = chance(entry_error_tenths);
    if (fields.entry_error) begin
      // an uncorrectable entry may show any field, the record flag included
      fields.overflow = below(2) == 1;
      fields.count = RECORD_COUNT_W'(below(1 << RECORD_COUNT_W));
      fields.count_ec0 = RECORD_COUNT_W'(below(1 << RECORD_COUNT_W));
    end
    // an entry may fail after the engines have passed it
    engines_saw_entry_error = fields.entry_error && below(2) == 0;
    next_l1id = next_l1id + 1'b1;
    slot = next_slot;
    frame.record = 1'b0;
    frame.head_id = next_head_id;
    frame.l1id = fields.l1id;
    frame.resend = 1'b0;
    add_head(fields, 1);
    frame.head = head_queue[$].head;
    expected_queue.push_back(frame);

    for (int q = 0; q < QUADRANTS; q++) begin
      int hits;
      int stale_at;
      bit gave_up;
      // An expired entry may have been searched in time by some quadrants and not by others.
      gave_up = (fields.expired && below(2) == 0) || expired_quadrants[q];
      hits = gave_up || fields.entry_error ? 0 : below(max_hits + 1);
      stale_at = (anomalies && chance(stale_marker_tenths)) ? below(hits + 1) : -1;
      for (int h = 0; h <= hits; h++) begin
        if (h == stale_at) begin
          push_word(q, make_word(
                    1'b1,
                    marker_payload(
                        (slot + SLOT_MODULUS - 1 - below(
                            4
                        )) % SLOT_MODULUS,
                        below(
                            8
                        ),
                        random_marker_status())
                    ));
        end
        if (h < hits) push_word(q, make_word(1'b0, random_hit()));
      end
      if (!(anomalies && chance(drop_marker_tenths))) begin
        logic [QUADRANT_STATUS_W-1:0] status;
        status = random_marker_status();
        if (gave_up) status[2] = 1'b1;
        if (engines_saw_entry_error) status[5] = 1'b1;
        push_word(q, make_word(1'b1, marker_payload(slot, hits, status)));
      end
    end
  endfunction

  function automatic void add_record(input int count, input int count_ec0, input bit ec0_overflow);
    trigger_head_t fields;
    tb_frame_t frame;
    int frames;
    fields = '0;
    fields.overflow = 1'b1;
    fields.l1id = next_l1id;
    fields.count = RECORD_COUNT_W'(count);
    fields.count_ec0 = RECORD_COUNT_W'(count_ec0);
    fields.ec0_overflow = ec0_overflow;
    // stray values in fields that a record does not use
    fields.bcid = BCID_W'(below(1 << BCID_W));
    fields.tag = TAG_W'(below(1 << TAG_W));
    frames = count + count_ec0;
    frame.record = 1'b1;
    frame.head_id = next_head_id;
    frame.resend = 1'b0;
    frame.head = fields;
    for (int k = 0; k < count; k++) begin
      frame.l1id = next_l1id + L1ID_W'(k);
      expected_queue.push_back(frame);
    end
    for (int k = 0; k < count_ec0; k++) begin
      frame.l1id = L1ID_W'(k);
      expected_queue.push_back(frame);
    end
    next_l1id = (count_ec0 > 0) ? L1ID_W'(count_ec0) : next_l1id + L1ID_W'(count);
    add_head(fields, frames);
  endfunction

  function automatic void add_random_entry(input bit anomalies);
    if (chance(record_tenths)) begin
      int count;
      int count_ec0;
      count = below(4) == 0 ? 0 : 1 + below(5);
      count_ec0 = (count == 0 || below(3) == 0) ? 1 + below(3) : 0;
      if (below(20) == 0) begin
        count = 0;
        count_ec0 = 0;
      end
      add_record(count, count_ec0, below(3) == 0);
    end else begin
      add_trigger(anomalies);
    end
  endfunction

  // MODEL OF THE EVENT READ
  logic [HIT_W-1:0] model_hits[$];

  // Flips put into the held copy of a hit, found again by the hit's payload.
  function automatic tb_hold_fault_t hold_fault(input logic [HIT_W-1:0] payload);
    tb_hold_fault_t fault;
    foreach (hold_faults[i]) begin
      if (hold_faults[i].payload == payload) begin
        fault = hold_faults[i];
        hold_faults.delete(i);
        return fault;
      end
    end
    fault.payload = payload;
    fault.flips = 0;
    fault.late = 1'b0;
    fault.sent = payload;
    return fault;
  endfunction

  function automatic logic [LINK_W-1:0] marker_status_bits(
      input logic [QUADRANT_STATUS_W-1:0] flags);
    logic [LINK_W-1:0] bits;
    bits = '0;
    bits[1] = flags[0];  // dropped
    bits[2] = flags[1];  // late
    bits[3] = flags[2];  // expired
    bits[4] = flags[3];  // index error
    bits[5] = flags[4];  // hit error
    bits[8] = flags[5];  // entry error
    return bits;
  endfunction

  function automatic logic [LINK_W-1:0] model_event(input trigger_head_t fields);
    logic [LINK_W-1:0] status;
    status = '0;
    model_hits.delete();
    for (int q = 0; q < QUADRANTS; q++) begin
      bit finished;
      finished = 1'b0;
      while (!finished) begin
        tb_word_t word;
        end_marker_t marker;
        int distance;
        if (model_queue[q].size() == 0) begin
          error($sformatf("model: quadrant %0d has no end marker for slot %0d", q, fields.slot));
          break;
        end
        word = model_queue[q][0];
        if (word.errors >= 2) begin
          void'(model_queue[q].pop_front());
          status[5] = 1'b1;
          model_uncorrectable++;
          continue;
        end
        if (!word.marker) begin
          tb_hold_fault_t fault;
          void'(model_queue[q].pop_front());
          model_corrected += word.errors;
          fault = hold_fault(word.payload);
          if (fault.flips < 2) begin
            model_hits.push_back(word.payload);
            model_corrected += fault.flips;
          end else begin
            // found before the first word the hit is dropped, found later it goes out flagged
            if (fault.late) model_hits.push_back(fault.sent);
            status[5] = 1'b1;
            model_uncorrectable++;
          end
          continue;
        end
        marker   = end_marker_t'(word.payload);
        distance = (int'(marker.slot) - int'(fields.slot) + SLOT_MODULUS) % SLOT_MODULUS;
        if (distance == 0) begin
          void'(model_queue[q].pop_front());
          model_corrected += word.errors;
          status |= marker_status_bits(marker.status);
          if (marker.status != '0) status[12+q] = 1'b1;
          finished = 1'b1;
        end else if (distance >= SLOT_MODULUS / 2) begin
          void'(model_queue[q].pop_front());
          model_corrected += word.errors;
          status[7] = 1'b1;
          model_mismatch++;
        end else begin
          status[7] = 1'b1;
          model_mismatch++;
          finished = 1'b1;
        end
      end
    end
    if (fields.entry_error) status[8] = 1'b1;
    return status;
  endfunction

  // FRAME CHECK
  function automatic void check_frame();
    tb_frame_t expected;
    logic [15:0] header[3];
    logic [15:0] status;
    int hit_words;
    if (expected_queue.size() == 0) begin
      error("frame received with none expected");
      return;
    end
    expected = expected_queue.pop_front();
    frames_received++;
    if (expected.resend) resent_frames++;
    if (head_queue.size() == 0 || head_queue[0].id != expected.head_id) begin
      error("frame does not belong to the head in front");
    end else begin
      head_queue[0].frames_left--;
    end

    if (expected.record) begin
      model_hits.delete();
      header[0] = {4'h1, expected.l1id};
      header[1] = 16'h0002;
      header[2] = 16'h0000;
      status = 16'h0001;
      status[9] = expected.head.ec0_overflow;
    end else begin
      status = model_event(expected.head);
      header[0] = {4'h1, expected.head.l1id};
      header[1] = {expected.head.bcid, expected.head.trigger_type, 2'b00};
      header[2] = {expected.head.tag, expected.head.window_before, expected.head.window_after};
    end
    if (expected.resend) begin
      model_hits.delete();
      status[6] = 1'b1;
      // the event is drained before the frame goes again, so nothing is waited for
      if (frame_fills != 0) error($sformatf("resent frame carries %0d fill words", frame_fills));
    end

    hit_words = 3 * frame_hits.size();
    if (frame_words.size() != 3 + hit_words + 3) begin
      error($sformatf("frame of %0d words holds %0d hits", frame_words.size(), frame_hits.size()));
      return;
    end
    for (int i = 0; i < 3; i++) begin
      if (frame_words[i] !== header[i]) begin
        error($sformatf(
              "header word %0d is %h, expected %h (L1ID %h)",
              i,
              frame_words[i],
              header[i],
              header[0][11:0]
              ));
      end
    end
    if (frame_hits.size() != model_hits.size()) begin
      error($sformatf(
            "L1ID %h: %0d hits, expected %0d", header[0][11:0], frame_hits.size(), model_hits.size()
            ));
    end else begin
      foreach (model_hits[i]) begin
        if (frame_hits[i] !== model_hits[i]) begin
          error(
              $sformatf(
              "L1ID %h hit %0d is %h, expected %h", header[0][11:0], i, frame_hits[i], model_hits[i]
              ));
        end
      end
    end
    if (frame_words[3+hit_words] !== {4'h2, 12'(frame_hits.size())}) begin
      error($sformatf(
            "trailer word 0 is %h with %0d hits", frame_words[3+hit_words], frame_hits.size()));
    end
    last_trailer_status = frame_words[4+hit_words];
    if (!expected.record && head.valid && head.expired) expired_head_frames++;
    if (frame_words[4+hit_words] !== status) begin
      error($sformatf(
            "L1ID %h status %h, expected %h", header[0][11:0], frame_words[4+hit_words], status));
    end
    begin
      logic [15:0] covered[$];
      for (int i = 0; i < 5 + hit_words; i++) covered.push_back(frame_words[i]);
      if (frame_words[5+hit_words] !== crc_words(covered)) begin
        error($sformatf("CRC %h, expected %h", frame_words[5+hit_words], crc_words(covered)));
      end
    end
    foreach (frame_gaps[i]) begin
      if (frame_gaps[i] != slot_period(frame_rate)) begin
        error($sformatf("slot gap %0d inside a frame at rate %0d", frame_gaps[i], frame_rate));
        break;
      end
    end
  endfunction

  // PARSER
  function automatic void parser_reset();
    parse_state = PARSE_BETWEEN;
    parse_index = 0;
    sync_remaining = SYNC_BURST;
    idle_run = 0;
    last_valid_cycle = -1;
    frame_words.delete();
    frame_hits.delete();
    frame_gaps.delete();
  endfunction

  function automatic void parse_word(input logic [15:0] word);
    int gap;
    gap = (last_valid_cycle < 0) ? 0 : int'(cycle - last_valid_cycle);
    if (check_gaps && last_valid_cycle >= 0 && gap != slot_period(cfg.rate)) begin
      error($sformatf("slot gap %0d at rate %0d", gap, cfg.rate));
    end
    last_valid_cycle = cycle;

    // The slot that leaves an unused state code repeats the last word and starts a sync burst.
    // It cuts a frame in progress as a link reset does.
    if (recovery_stage == 2) begin
      recovery_stage = 0;
      recoveries_seen++;
      assertions_resume = 1'b1;
      if (parse_state != PARSE_BETWEEN) begin
        aborted_frames++;
        if (expected_queue.size() == 0) error("frame cut with none expected");
        else expected_queue[0].resend = 1'b1;
        parse_state = PARSE_BETWEEN;
      end
      sync_remaining = SYNC_BURST;
      return;
    end

    case (parse_state)
      PARSE_BETWEEN: begin
        if (sync_remaining > 0) begin
          if (word !== WORD_SYNC) error($sformatf("%h in a sync burst", word));
          sync_remaining--;
          idle_run = 0;
        end else if (word === WORD_SYNC) begin
          if (idle_run != SYNC_SPACING - 1)
            error($sformatf("sync word after %0d idle words", idle_run));
          idle_run = 0;
        end else if (word === WORD_IDLE) begin
          if (idle_run >= SYNC_SPACING - 1) error("idle word where a sync word is due");
          idle_run++;
        end else if (word[15:12] == 4'h1) begin
          frame_words.delete();
          frame_hits.delete();
          frame_gaps.delete();
          frame_fills = 0;
          frame_words.push_back(word);
          frame_rate  = rate_sampled;
          parse_state = PARSE_HEADER;
          parse_index = 1;
          if (latency_armed && latency_head_id == (head_queue.size() > 0 ? head_queue[0].id : -1)) begin
            latency_measured = int'(cycle - latency_start);
            latency_armed = 1'b0;
          end
        end else begin
          error($sformatf("word %h between frames", word));
        end
      end

      PARSE_HEADER: begin
        frame_gaps.push_back(gap);
        frame_words.push_back(word);
        parse_index++;
        if (parse_index == 3) parse_state = PARSE_BODY;
      end

      PARSE_BODY: begin
        frame_gaps.push_back(gap);
        if (word[15]) begin
          frame_words.push_back(word);
          hit_assembly = '0;
          hit_assembly[46:32] = word[14:0];
          parse_state = PARSE_HIT;
          parse_index = 1;
        end else if (word === WORD_FILL) begin
          fills_seen++;
          frame_fills++;
        end else if (word[15:12] == 4'h2) begin
          frame_words.push_back(word);
          parse_state = PARSE_TRAILER;
          parse_index = 1;
        end else begin
          error($sformatf("word %h inside a frame", word));
        end
      end

      PARSE_HIT: begin
        frame_gaps.push_back(gap);
        frame_words.push_back(word);
        if (parse_index == 1) begin
          hit_assembly[31:16] = word;
          parse_index = 2;
        end else begin
          hit_assembly[15:0] = word;
          frame_hits.push_back(hit_assembly);
          parse_state = PARSE_BODY;
        end
      end

      PARSE_TRAILER: begin
        frame_gaps.push_back(gap);
        frame_words.push_back(word);
        parse_index++;
        if (parse_index == 3) begin
          check_frame();
          parse_state = PARSE_BETWEEN;
        end
      end

      default: error("parser state");
    endcase
  endfunction

  // MONITOR
  int reset_cycles;
  int last_reset_cycles;
  bit reset_edge_seen;  // the last edge sampled the reset low

  always @(posedge clk) begin
    cycle++;
    if (cycle - test_start_cycle > cycle_budget) begin
      $display("[%0d] %s: ERROR cycle budget of %0d used up with %0d frames and %0d heads waiting",
               cycle, test_name, cycle_budget, expected_queue.size(), head_queue.size());
      $fatal(1, "cycle watchdog");
    end
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (link_valid !== 1'b0 || link_word !== WORD_IDLE)) begin
        error("link active during reset");
      end
      if (reset_cycles > 1 && (head_pop !== 1'b0 || event_pop !== '0)) begin
        error("pop during reset");
      end
    end else begin
      reset_edge_seen = reset_cycles > 0;
      if (reset_edge_seen) last_reset_cycles = reset_cycles;
      reset_cycles = 0;
      for (int c = 0; c < COUNTERS; c++) dut_steps[c] += int'(count_steps[c]);

      // After a reset of one cycle the reset edge alone puts the idle word outside a slot.
      if (link_word !== previous_word && !link_valid
          && !(reset_edge_seen && link_word === WORD_IDLE)) begin
        error("link word changed outside a slot");
      end
      if (link_valid) parse_word(link_word);
      if (recovery_stage == 1) recovery_stage = 2;

      if (latency_armed && latency_start < 0 && head.valid && head.closed) latency_start = cycle;

      if (link_reset) begin
        link_resets_issued++;
        if (parse_state != PARSE_BETWEEN) begin
          aborted_frames++;
          if (expected_queue.size() == 0) error("frame cut with none expected");
          else expected_queue[0].resend = 1'b1;
          parse_state = PARSE_BETWEEN;
        end
        sync_remaining = SYNC_BURST;
      end

      if (head_pop) begin
        if (head_queue.size() == 0) begin
          error("head popped with none shown");
        end else begin
          if (head_queue[0].frames_left != 0) error("head popped before its frames were sent");
          void'(head_queue.pop_front());
        end
      end

      for (int q = 0; q < QUADRANTS; q++) begin
        if (event_pop[q]) begin
          credit[q]++;
          words_popped[q]++;
          if (credit[q] > EVENT_DEPTH)
            error($sformatf("quadrant %0d returned too many credits", q));
        end
      end
    end
    previous_word = link_word;
    rate_sampled  = cfg.rate;
  end

  // DRIVER
  trigger_head_t head_shown;

  function automatic void clear_state();
    for (int q = 0; q < QUADRANTS; q++) begin
      write_queue[q].delete();
      model_queue[q].delete();
      credit[q] = EVENT_DEPTH;
      min_credit[q] = EVENT_DEPTH;
      words_written[q] = 0;
      words_popped[q] = 0;
    end
    head_queue.delete();
    expected_queue.delete();
    next_slot = 0;
    parser_reset();
    for (int c = 0; c < COUNTERS; c++) dut_steps[c] = 0;
    model_corrected = 0;
    model_uncorrectable = 0;
    model_mismatch = 0;
    frames_received = 0;
    link_resets_issued = 0;
    upsets_injected = 0;
    aborted_frames = 0;
    resent_frames = 0;
    fills_seen = 0;
    hold_faults.delete();
    hold_singles = 0;
    hold_doubles = 0;
    hold_late = 0;
    hold_flipped_word = '0;
    state_upsets = 0;
    recoveries_seen = 0;
    recovery_stage = 0;
    expired_head_frames = 0;
    last_trailer_status = '0;
  endfunction

  // Flip one bit in the first copy of a triplicated register.
  task automatic inject_upset();
    int target;
    int position;
    target = below(4);
    case (target)
      0: begin
        position = below($bits(dut.u_framer.u_control.copy_r[0]));
        dut.u_framer.u_control.copy_r[0][position] = !dut.u_framer.u_control.copy_r[0][position];
      end
      1: begin
        position = below($bits(dut.u_reader.u_control.copy_r[0]));
        dut.u_reader.u_control.copy_r[0][position] = !dut.u_reader.u_control.copy_r[0][position];
      end
      2: begin
        position = below(2 * EVENT_CREDIT_W);
        dut.g_fifo[1].u_fifo.u_pointers.copy_r[0][position] =
            !dut.g_fifo[1].u_fifo.u_pointers.copy_r[0][position];
      end
      default: begin
        position = below(QUADRANTS);
        dut.u_event_pop.copy_r[0][position] = !dut.u_event_pop.copy_r[0][position];
      end
    endcase
    upsets_injected++;
  endtask

  // Put the framer state into its unused code by writing two copies, which the vote cannot mend.
  // The framer assertions hold only for legal codes, so they pause until the link has recovered.
  task automatic inject_state_upset();
    int top;
    int spared;
    top = $bits(dut.u_framer.u_control.copy_r[0]) - 1;
    spared = below(TMR_COPIES);
    $assertoff(0, dut.u_framer);
    for (int k = 0; k < TMR_COPIES; k++) begin
      if (k != spared) dut.u_framer.u_control.copy_r[k][top-:FRAME_STATE_W] = FRAME_STATE_UNUSED;
    end
    upsets_injected++;
    state_upsets++;
    recovery_stage = 1;
  endtask

  // Flip bits of the hit held for the link.
  task automatic inject_hold_flips(input int flips, input bit late);
    tb_hold_fault_t fault;
    int first_bit;
    int second_bit;
    fault.payload = dut.u_reader.hit_r.data.payload;
    fault.flips = flips;
    fault.late = late;
    first_bit = below(EVENT_WORD_W);
    second_bit = (first_bit + 1 + below(EVENT_WORD_W - 1)) % EVENT_WORD_W;
    dut.u_reader.hit_r[first_bit] = !dut.u_reader.hit_r[first_bit];
    if (flips > 1) dut.u_reader.hit_r[second_bit] = !dut.u_reader.hit_r[second_bit];
    hold_flipped_word = dut.u_reader.hit_r;
    // the first word left before the flips
    fault.sent = {fault.payload[HIT_W-1:32], dut.u_reader.hit_r.data.payload[31:0]};
    hold_faults.push_back(fault);
    if (flips > 1) hold_doubles++;
    else hold_singles++;
    if (late) hold_late++;
  endtask

  always @(negedge clk) begin
    trigger_head_t front;

    // The release copies change at once and the reset follows a cycle later, as from the
    // synchronizer chains.
    if (rst_n != release_tmr_n[0]) begin
      rst_n = release_tmr_n[0];
      if (!rst_n) clear_state();
    end
    if (reset_request) begin
      reset_request = 1'b0;
      release_tmr_n = '0;
    end
    if (release_request) begin
      release_request = 1'b0;
      release_tmr_n   = '1;
    end
    if (rate_change_request) begin
      rate_change_request = 1'b0;
      cfg.rate = rate_request;
    end

    // link reset
    link_reset = 1'b0;
    if (rst_n && (link_reset_request || (link_reset_per_mille > 0 && below(
            1000
        ) < link_reset_per_mille))) begin
      link_reset = 1'b1;
    end
    link_reset_request = 1'b0;

    // head
    front = '0;
    if (head_queue.size() > 0) begin
      front = head_queue[0].head;
      front.closed = cycle >= head_queue[0].close_cycle;
    end
    if (head_lag) begin
      head = head_shown;
      head_shown = front;
    end else begin
      head = front;
      head_shown = front;
    end

    // event words
    for (int q = 0; q < QUADRANTS; q++) begin
      event_valid[q] = 1'b0;
      write_data_flip[q] = '0;
      write_code_flip[q] = '0;
      if (rst_n && write_queue[q].size() > 0 && credit[q] > 0 && below(100) < write_percent) begin
        tb_word_t word;
        word = write_queue[q].pop_front();
        write_data[q] = {word.marker, word.payload};
        write_data_flip[q] = word.data_flip;
        write_code_flip[q] = word.code_flip;
        event_valid[q] = 1'b1;
        credit[q]--;
        words_written[q]++;
        if (credit[q] < min_credit[q]) min_credit[q] = credit[q];
      end
    end

    if (upset_request) begin
      upset_request = 1'b0;
      inject_upset();
    end

    if (assertions_resume) begin
      assertions_resume = 1'b0;
      $asserton(0, dut.u_framer);
    end

    if (rst_n && !link_reset && recovery_stage == 0 && (
        (state_upset_request == STATE_UPSET_IDLE && parse_state == PARSE_BETWEEN
         && sync_remaining == 0 && head_queue.size() == 0 && expected_queue.size() == 0)
        || (state_upset_request == STATE_UPSET_FRAME && parse_state inside {PARSE_BODY, PARSE_HIT})))
    begin
      state_upset_request = STATE_UPSET_NONE;
      inject_state_upset();
    end

    // a hit not flipped before, either not started or with its first word sent
    if (hold_flip_request > 0 && rst_n && !link_reset && dut.u_reader.control_r.hit_valid
        && dut.u_framer.control_r.hit_word == (hold_flip_late ? 2'd1 : 2'd0)
        && dut.u_reader.hit_r != hold_flipped_word) begin
      inject_hold_flips(hold_flip_request, hold_flip_late);
      hold_flip_request = 0;
    end
  end

  // TEST FLOW
  task automatic set_rate(input logic [RATE_W-1:0] rate);
    rate_request = rate;
    rate_change_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic pulse_link_reset();
    link_reset_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  function automatic void default_traffic();
    write_percent = 60;
    max_hits = 4;
    status_tenths = 100;
    single_error_tenths = 0;
    double_error_tenths = 0;
    drop_marker_tenths = 0;
    stale_marker_tenths = 0;
    record_tenths = 40;
    expired_tenths = 30;
    entry_error_tenths = 20;
    close_delay_max = 40;
    trigger_gap_max = 60;
    link_reset_per_mille = 0;
    expired_quadrants = '0;
    head_lag = 1'b0;
    check_gaps = 1'b1;
  endfunction

  task automatic begin_test(input string name, input logic [RATE_W-1:0] rate);
    test_name = name;
    errors = 0;
    test_start_cycle = cycle;
    cycle_budget = BUDGET_BASE_CYCLES;
    default_traffic();
    // the rate changes while the link is held in reset
    @(posedge clk);
    reset_request = 1'b1;
    @(posedge clk);
    rate_request = rate;
    rate_change_request = 1'b1;
    repeat (3) @(posedge clk);
    release_request = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_idle();
    longint start;
    start = cycle;
    while ((expected_queue.size() > 0 || head_queue.size() > 0 || parse_state != PARSE_BETWEEN
            || sync_remaining > 0) && cycle - start < longint'(TEST_TIMEOUT)) begin
      @(posedge clk);
    end
    if (cycle - start >= longint'(TEST_TIMEOUT)) begin
      error(
          $sformatf(
          "timeout with %0d frames and %0d heads waiting", expected_queue.size(), head_queue.size()
          ));
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic generate_entries(input int entries, input bit anomalies);
    for (int i = 0; i < entries; i++) begin
      while (head_queue.size() >= TRIGGER_DEPTH) @(posedge clk);
      add_random_entry(anomalies);
      repeat (below(trigger_gap_max + 1)) @(posedge clk);
    end
  endtask

  // A lost or uncorrectable end marker ends its quadrant only at a later trigger's marker.
  task automatic finish_with_trigger();
    while (head_queue.size() >= TRIGGER_DEPTH) @(posedge clk);
    add_trigger(1'b0);
  endtask

  task automatic end_test();
    wait_idle();
    for (int q = 0; q < QUADRANTS; q++) begin
      if (credit[q] != EVENT_DEPTH || words_popped[q] != words_written[q]) begin
        error($sformatf(
              "quadrant %0d: %0d written, %0d popped", q, words_written[q], words_popped[q]));
      end
      if (model_queue[q].size() != 0 || write_queue[q].size() != 0) begin
        error($sformatf("quadrant %0d: words left over", q));
      end
    end
    if (hold_faults.size() != 0) begin
      error($sformatf("%0d flipped hits never reached a frame", hold_faults.size()));
    end
    if (dut_steps[COUNT_EVENT_CORRECTED] != model_corrected) begin
      error($sformatf(
            "corrected count %0d, expected %0d", dut_steps[COUNT_EVENT_CORRECTED], model_corrected
            ));
    end
    if (dut_steps[COUNT_EVENT_UNCORRECTABLE] != model_uncorrectable) begin
      error($sformatf(
            "uncorrectable count %0d, expected %0d",
            dut_steps[COUNT_EVENT_UNCORRECTABLE],
            model_uncorrectable
            ));
    end
    if (dut_steps[COUNT_SLOT_MISMATCH] != model_mismatch) begin
      error($sformatf(
            "slot mismatch count %0d, expected %0d", dut_steps[COUNT_SLOT_MISMATCH], model_mismatch
            ));
    end
    if (dut_steps[COUNT_FRAMES] != frames_received) begin
      error($sformatf("frame count %0d, %0d received", dut_steps[COUNT_FRAMES], frames_received));
    end
    if (dut_steps[COUNT_LINK_RESETS] != link_resets_issued) begin
      error($sformatf(
            "link reset count %0d, %0d issued", dut_steps[COUNT_LINK_RESETS], link_resets_issued));
    end
    if (dut_steps[COUNT_TMR_BUILDER] != upsets_injected) begin
      error($sformatf(
            "mismatch count %0d, %0d upsets", dut_steps[COUNT_TMR_BUILDER], upsets_injected));
    end
    for (int c = 0; c < COUNTERS; c++) begin
      if (!(counter_e'(c) inside {COUNT_EVENT_CORRECTED, COUNT_EVENT_UNCORRECTABLE, COUNT_SLOT_MISMATCH,
                      COUNT_FRAMES, COUNT_LINK_RESETS, COUNT_TMR_BUILDER}) && dut_steps[c] != 0) begin
        error($sformatf("counter %0d stepped by another unit's field", c));
      end
    end
    if (errors == 0) tests_passed++;
    else tests_failed++;
    $display(
        "%s: %s, frames %0d, resent %0d, fills %0d, corrected %0d, uncorrectable %0d, mismatches %0d, cycles %0d of %0d",
        test_name, errors == 0 ? "pass" : "FAIL", frames_received, resent_frames, fills_seen,
        model_corrected, model_uncorrectable, model_mismatch, cycle - test_start_cycle,
        cycle_budget);
  endtask

  function automatic void require(input bit condition, input string message);
    if (!condition) error(message);
  endfunction

  // TESTS
  task automatic test_crc_reference();
    logic [15:0] words[$];
    test_name = "crc_reference";
    errors = 0;
    // "123456789" as big-endian words; the check value of this CRC is 0x29B1
    words = '{16'h3132, 16'h3334, 16'h3536, 16'h3738};
    begin
      logic [15:0] crc;
      crc = crc_words(words);
      crc = crc_byte(crc, 8'h39);
      require(crc == 16'h29B1, $sformatf("reference CRC %h", crc));
    end
    if (errors == 0) tests_passed++;
    else tests_failed++;
  endtask

  task automatic test_sync_spacing(input logic [RATE_W-1:0] rate);
    begin_test($sformatf("sync_spacing_rate%0d", rate), rate);
    repeat (700 * slot_period(rate)) @(posedge clk);
    require(sync_remaining == 0, "sync burst not finished");
    // frames in between do not restart the idle run
    generate_entries(3, 1'b0);
    wait_idle();
    repeat (300 * slot_period(rate)) @(posedge clk);
    end_test();
  endtask

  task automatic test_random(input string name, input logic [RATE_W-1:0] rate, input int entries);
    begin_test(name, rate);
    generate_entries(entries, 1'b0);
    end_test();
  endtask

  task automatic test_engines_ahead();
    begin_test("engines_ahead_rate0", 2'd0);
    write_percent = 100;
    trigger_gap_max = 2;
    close_delay_max = 0;
    max_hits = 6;
    record_tenths = 0;
    expired_tenths = 0;
    entry_error_tenths = 0;
    generate_entries(120, 1'b0);
    wait_idle();
    require(min_credit[0] == 0 && min_credit[3] == 0, "event FIFOs never filled");
    end_test();
  endtask

  // With every event in the FIFOs ahead of its frame, only a frame without hits may wait for its
  // four end markers, and then for one slot.
  task automatic test_throughput();
    begin_test("throughput_rate1280", 2'd2);
    write_percent = 100;
    trigger_gap_max = 0;
    close_delay_max = 0;
    max_hits = 2;
    record_tenths = 0;
    expired_tenths = 0;
    entry_error_tenths = 0;
    generate_entries(200, 1'b0);
    wait_idle();
    require(fills_seen <= frames_received / 10, $sformatf(
            "%0d fill words in %0d frames", fills_seen, frames_received));
    end_test();
  endtask

  task automatic test_fill_words();
    begin_test("slow_hits_fill", 2'd2);
    write_percent = 4;
    max_hits = 5;
    close_delay_max = 0;
    generate_entries(30, 1'b0);
    wait_idle();
    require(fills_seen > 0, "no fill words seen");
    end_test();
  endtask

  task automatic test_records();
    begin_test("overflow_records", 2'd2);
    record_tenths = 1000;
    for (int i = 0; i < 4; i++) begin
      add_record(1 + below(6), 0, 1'b0);
      add_record(0, 1 + below(3), 1'b0);
      add_record(2 + below(3), 1 + below(3), 1'b0);
      add_record(1 + below(3), 1 + below(3), 1'b1);
      add_record(0, 0, 1'b0);
      add_trigger(1'b0);
      repeat (below(200)) @(posedge clk);
    end
    // L1ID wrap inside a record
    next_l1id = 12'hFFE;
    add_record(5, 0, 1'b0);
    add_trigger(1'b0);
    record_tenths = 300;
    generate_entries(40, 1'b0);
    end_test();
  endtask

  task automatic test_slot_mismatch();
    begin_test("slot_mismatch_realign", 2'd2);
    drop_marker_tenths  = 60;
    stale_marker_tenths = 80;
    generate_entries(150, 1'b1);
    finish_with_trigger();
    wait_idle();
    require(model_mismatch > 0, "no slot mismatch seen");
    end_test();
  endtask

  task automatic test_word_errors();
    begin_test("event_word_errors", 2'd1);
    single_error_tenths = 60;
    double_error_tenths = 20;
    max_hits = 5;
    generate_entries(150, 1'b0);
    single_error_tenths = 0;
    double_error_tenths = 0;
    finish_with_trigger();
    wait_idle();
    require(model_corrected > 0 && model_uncorrectable > 0, "no word errors seen");
    end_test();
  endtask

  // The head turns expired while its frame is sent. Only the quadrants that gave up flag it.
  task automatic test_expired_while_sending();
    bit gave_up;
    begin_test("expired_while_sending", 2'd0);
    status_tenths = 0;
    expired_tenths = 0;
    entry_error_tenths = 0;
    record_tenths = 0;
    close_delay_max = 0;
    write_percent = 20;
    max_hits = 6;
    for (int i = 0; i < 12; i++) begin
      gave_up = (i % 2 == 1);
      if (gave_up) expired_quadrants[below(QUADRANTS)] = 1'b1;
      add_trigger(1'b0);
      expired_quadrants = '0;
      wait_in_frame(1'b0);
      if (head_queue.size() > 0) head_queue[0].head.expired = 1'b1;
      wait_idle();
      require(
          last_trailer_status[3] == gave_up, $sformatf(
          "trigger %0d: expired flag %b, a quadrant gave up %b", i, last_trailer_status[3], gave_up
          ));
    end
    require(expired_head_frames == 12, $sformatf(
            "%0d of 12 trailers left with the head expired", expired_head_frames));
    end_test();
  endtask

  // One flip in the held hit is corrected and counted. Two flips drop the hit if they come before
  // its first word, and flag the frame if they come later.
  task automatic test_held_hit_upsets();
    longint start;
    begin_test("held_hit_upsets", 2'd1);
    single_error_tenths = 60;
    max_hits = 6;
    fork
      generate_entries(160, 1'b0);
      for (int i = 0; i < 60; i++) begin
        repeat (below(200)) @(posedge clk);
        hold_flip_request = 1 + i % 2;
        hold_flip_late = (i % 4) >= 2;
        start = cycle;
        while (hold_flip_request != 0 && cycle - start < 5_000) @(posedge clk);
        hold_flip_request = 0;
      end
    join
    $display("held hit flips: %0d single, %0d double, %0d of them after the first word",
             hold_singles, hold_doubles, hold_late);
    require(hold_singles > 15 && hold_doubles > 15 && hold_late > 15, "too few held hits flipped");
    end_test();
  endtask

  task automatic test_link_reset_outside();
    begin_test("link_reset_outside_frame", 2'd2);
    repeat (100) @(posedge clk);
    pulse_link_reset();
    repeat (60) @(posedge clk);
    generate_entries(5, 1'b0);
    wait_idle();
    pulse_link_reset();
    repeat (30) @(posedge clk);
    generate_entries(5, 1'b0);
    end_test();
  endtask

  // Wait until the parser is inside a frame body, or give up after a while.
  task automatic wait_in_frame(input bit need_hits);
    longint start;
    start = cycle;
    while (!(parse_state inside {PARSE_BODY, PARSE_HIT} && (!need_hits || frame_hits.size() > 0))
           && cycle - start < 20_000) begin
      @(posedge clk);
    end
  endtask

  task automatic test_link_reset_mid_frame(input logic [RATE_W-1:0] rate);
    begin_test($sformatf("link_reset_mid_frame_rate%0d", rate), rate);
    max_hits = 6;
    write_percent = 30;
    fork
      generate_entries(40, 1'b0);
      begin
        for (int i = 0; i < 10; i++) begin
          wait_in_frame(i % 2 == 0);
          repeat (below(6)) @(posedge clk);
          pulse_link_reset();
          repeat (below(400)) @(posedge clk);
        end
      end
    join
    wait_idle();
    require(aborted_frames > 0, "no frame was cut");
    end_test();
  endtask

  task automatic test_link_reset_twice();
    int threshold;
    begin_test("link_reset_burst_and_twice", 2'd1);
    max_hits = 6;
    write_percent = 30;
    fork
      generate_entries(30, 1'b0);
      begin
        for (int i = 0; i < 6; i++) begin
          wait_in_frame(1'b1);
          pulse_link_reset();
          // again during the burst
          threshold = SYNC_BURST - 3 - below(8);
          while (sync_remaining > threshold) @(posedge clk);
          pulse_link_reset();
          // and in the resent frame, or back to back
          if (i % 2 == 0) begin
            wait_in_frame(1'b0);
            pulse_link_reset();
          end else begin
            link_reset_request = 1'b1;
            @(posedge clk);
            link_reset_request = 1'b1;
            @(posedge clk);
          end
          repeat (below(300)) @(posedge clk);
        end
      end
    join
    end_test();
  endtask

  task automatic test_link_reset_random();
    begin_test("link_reset_random_records", 2'd0);
    link_reset_per_mille = 2;
    record_tenths = 200;
    max_hits = 3;
    generate_entries(80, 1'b0);
    link_reset_per_mille = 0;
    end_test();
  endtask

  task automatic test_header_latency();
    int worst[3];
    begin_test("header_latency", 2'd2);
    close_delay_max = 0;
    check_gaps = 1'b0;
    for (int rate = 0; rate < 3; rate++) begin
      worst[rate] = 0;
      set_rate(RATE_W'(rate));
      for (int trial = 0; trial < 12; trial++) begin
        wait_idle();
        repeat (below(300)) @(posedge clk);
        latency_armed = 1'b1;
        latency_start = -1;
        latency_measured = -1;
        latency_head_id = next_head_id;
        add_trigger(1'b0);
        wait_idle();
        if (latency_measured < 0 || latency_measured > HEADER_LATENCY_LIMIT) begin
          error($sformatf("header latency %0d at rate %0d", latency_measured, rate));
        end
        if (latency_measured > worst[rate]) worst[rate] = latency_measured;
        latency_armed = 1'b0;
      end
    end
    $display("header latency, worst of 12 (cycles): rate 320 %0d, 640 %0d, 1280 %0d", worst[0],
             worst[1], worst[2]);
    end_test();
  endtask

  task automatic test_rate_change();
    begin_test("rate_change_between_frames", 2'd2);
    check_gaps = 1'b0;
    fork
      generate_entries(80, 1'b0);
      for (int i = 0; i < 40; i++) begin
        repeat (below(300)) @(posedge clk);
        rate_request = RATE_W'(below(4));
        rate_change_request = 1'b1;
      end
    join
    end_test();
  endtask

  task automatic test_head_lag();
    begin_test("head_shown_late", 2'd2);
    head_lag = 1'b1;
    trigger_gap_max = 5;
    generate_entries(60, 1'b0);
    end_test();
  endtask

  task automatic test_reset_mid_frame();
    begin_test("reset_mid_frame", 2'd2);
    max_hits = 6;
    write_percent = 30;
    fork
      generate_entries(12, 1'b0);
    join_none
    wait_in_frame(1'b1);
    disable fork;
    reset_request = 1'b1;
    @(posedge clk);
    repeat (5) @(posedge clk);
    // access in the first cycle after reset: head closed and words ready as reset ends
    close_delay_max = 0;
    write_percent   = 100;
    add_trigger(1'b0);
    head_queue[0].close_cycle = 0;
    release_request = 1'b1;
    repeat (2) @(posedge clk);
    require(words_written[0] > 0 && rst_n, "no write in the first cycle after reset");
    generate_entries(10, 1'b0);
    end_test();
  endtask

  // A reset of one cycle in mid-frame, with the event FIFOs and the head still full. The link
  // restarts with a sync burst and later frames go out whole.
  task automatic test_reset_one_cycle(input logic [RATE_W-1:0] rate);
    int delay;
    begin_test($sformatf("reset_one_cycle_rate%0d", rate), rate);
    max_hits = 6;
    write_percent = 30;
    for (int i = 0; i < 6; i++) begin
      fork
        generate_entries(4, 1'b0);
      join_none
      wait_in_frame(i % 2 == 0);
      delay = below(4 * slot_period(rate));
      while (delay > 0 && parse_state inside {PARSE_BODY, PARSE_HIT}) begin
        @(posedge clk);
        delay--;
      end
      disable fork;
      require(parse_state != PARSE_BETWEEN, "no frame open at the reset");
      reset_request = 1'b1;
      @(posedge clk);
      release_request = 1'b1;
      repeat (3) @(posedge clk);
      require(last_reset_cycles == 1, $sformatf("reset of %0d cycles", last_reset_cycles));
      wait_idle();
    end
    generate_entries(10, 1'b0);
    end_test();
  endtask

  task automatic test_upsets();
    begin_test("triplicated_state_upsets", 2'd2);
    fork
      generate_entries(60, 1'b0);
      for (int i = 0; i < 30; i++) begin
        repeat (20 + below(200)) @(posedge clk);
        upset_request = 1'b1;
      end
    join
    end_test();
  endtask

  // Two copies of the framer state are set to the unused code, between frames with nothing held
  // and in mid-frame. Either way the link must send a full sync burst, and a frame cut by it is
  // sent again flagged, before the later frames in their order.
  task automatic test_unused_state(input logic [RATE_W-1:0] rate);
    begin_test($sformatf("unused_state_rate%0d", rate), rate);
    max_hits = 6;
    write_percent = 30;
    for (int i = 0; i < 8; i++) begin
      state_upset_request = (i % 2 == 0) ? STATE_UPSET_FRAME : STATE_UPSET_IDLE;
      if (state_upset_request == STATE_UPSET_FRAME) generate_entries(2 + below(4), 1'b0);
      while (state_upset_request != STATE_UPSET_NONE || recovery_stage != 0) @(posedge clk);
      wait_idle();
      generate_entries(below(3), 1'b0);
    end
    wait_idle();
    require(state_upsets == 8 && recoveries_seen == 8, $sformatf(
            "%0d state upsets, %0d recoveries seen", state_upsets, recoveries_seen));
    require(aborted_frames == 4 && resent_frames == 4, $sformatf(
            "%0d frames cut, %0d resent, expected 4", aborted_frames, resent_frames));
    end_test();
  endtask

  initial begin
    rst_n = 1'b0;
    release_tmr_n = '0;
    cfg = '0;
    cfg.rate = RATE_1280;
    link_reset = 1'b0;
    head = '0;
    head_shown = '0;
    event_valid = '0;
    for (int q = 0; q < QUADRANTS; q++) begin
      write_data[q] = '0;
      write_data_flip[q] = '0;
      write_code_flip[q] = '0;
    end
    cycle = 0;
    reset_cycles = 0;
    last_reset_cycles = 0;
    reset_edge_seen = 1'b0;
    previous_word = WORD_IDLE;
    next_head_id = 0;
    next_l1id = '0;
    latency_armed = 1'b0;
    latency_start = -1;
    reset_request = 1'b0;
    release_request = 1'b0;
    link_reset_request = 1'b0;
    upset_request = 1'b0;
    state_upset_request = STATE_UPSET_NONE;
    assertions_resume = 1'b0;
    test_start_cycle = 0;
    cycle_budget = BUDGET_BASE_CYCLES;
    hold_flip_request = 0;
    hold_flip_late = 1'b0;
    rate_change_request = 1'b0;
    tests_passed = 0;
    tests_failed = 0;
    default_traffic();
    build_crc_table();
    clear_state();

    test_crc_reference();
    test_sync_spacing(2'd2);
    test_sync_spacing(2'd0);
    test_random("random_rate1280", 2'd2, 300);
    test_random("random_rate640", 2'd1, 150);
    test_random("random_rate320", 2'd0, 100);
    test_random("random_rate_code3", 2'd3, 40);
    test_engines_ahead();
    test_throughput();
    test_fill_words();
    test_records();
    test_slot_mismatch();
    test_word_errors();
    test_held_hit_upsets();
    test_expired_while_sending();
    test_link_reset_outside();
    test_link_reset_mid_frame(2'd2);
    test_link_reset_mid_frame(2'd1);
    test_link_reset_mid_frame(2'd0);
    test_link_reset_twice();
    test_link_reset_random();
    test_header_latency();
    test_rate_change();
    test_head_lag();
    test_reset_mid_frame();
    test_reset_one_cycle(2'd2);
    test_reset_one_cycle(2'd0);
    test_upsets();
    test_unused_state(2'd2);
    test_unused_state(2'd1);
    test_unused_state(2'd0);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1);
    $finish;
  end

endmodule
