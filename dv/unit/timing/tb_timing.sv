module tb_timing;

  import fv_pkg::*;

  localparam int TRIGGER_DELAY = 5;  // cycles from the decode cycle to o_trigger_valid
  localparam int CAL_CAPACITY = 4;
  localparam int SLOT_BITS = $bits(fv_timing_pkg::cal_slot_t);
  localparam int SEED = 20240611;
  localparam logic [COMMAND_W-1:0] IDLE_WORD = 8'hA9;
  localparam logic [TMR_COPIES-1:0] ALL_COPIES = '1;

  // Codewords as listed in the specification, kept apart from the package table
  localparam logic [7:0] CODEWORD[16] = '{
      8'hA9,
      8'h1D,
      8'h71,
      8'hC5,
      8'h3A,
      8'h8E,
      8'h56,
      8'hE2,
      8'h24,
      8'h90,
      8'h48,
      8'hFC,
      8'h03,
      8'hB7,
      8'h6F,
      8'hDB
  };

  typedef enum int {
    IDLE = 0,
    L1A = 1,
    BC0 = 2,
    EC0 = 3,
    CAL = 4,
    LINK_RESET = 5,
    L1A_BC0 = 6,
    BC0_EC0 = 7
  } command_t;

  typedef struct {
    int trigger_type;
    int tag;
    int l1id;
    int bcid;
  } expected_trigger_t;

  typedef struct {
    int due;
    int latency;  // LATENCY sampled with the CAL
  } model_cal_t;

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic         [ TMR_COPIES-1:0] rst_tmr_n;
  logic         [ TMR_COPIES-1:0] release_tmr_n;  // one cycle ahead of rst_tmr_n
  logic                           strobe;
  logic         [  COMMAND_W-1:0] command;
  config_t                        cfg;
  logic                           hit_count_valid;
  logic         [HIT_COUNT_W-1:0] hit_count;
  logic         [      TAG_W-1:0] hit_count_tag;
  timebase_t                      timebase;
  logic                           trigger_valid;
  trigger_t                       trigger;
  logic                           accepted;
  logic         [      TAG_W-1:0] accepted_tag;
  logic         [  LATENCY_W-1:0] sampled_latency;
  logic                           ec0;
  logic                           link_reset;
  logic         [     PIXELS-1:0] inject;
  count_steps_t                   steps;

  fv_timing dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_bc_strobe      (strobe),
      .i_command        (command),
      .i_config         (cfg),
      .i_hit_count_valid(hit_count_valid),
      .i_hit_count      (hit_count),
      .i_hit_count_tag  (hit_count_tag),
      .o_timebase       (timebase),
      .o_trigger_valid  (trigger_valid),
      .o_trigger        (trigger),
      .o_accepted       (accepted),
      .o_accepted_tag   (accepted_tag),
      .o_latency        (sampled_latency),
      .o_ec0            (ec0),
      .o_link_reset     (link_reset),
      .o_inject         (inject),
      .o_count_steps    (steps)
  );

  always #5 clk = ~clk;

  // RESULTS
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // REFERENCE MODEL
  // State as seen in the current cycle; model_edge() moves it over one clock edge with the inputs
  // that the DUT samples at that edge.
  longint cycle = 0;
  bit model_phase0;
  int model_tag;
  int model_crossings;
  int model_bcid;  // BCID of the current crossing, before a BC0 in it
  int model_previous_bcid;
  bit model_decode;
  logic [7:0] model_word;
  int model_source;
  int model_latency;
  int model_cal_delay;
  int model_l1id;
  bit model_bc0_seen;
  bit model_inject_armed;
  bit model_self_pending;
  int model_self_tag;
  model_cal_t model_cal[$];  // in the order of the CALs
  logic [PIXELS-1:0] model_inject;
  int model_steps[COUNTERS];
  bit upset_now = 0;

  expected_trigger_t expected_trigger[longint];
  int expected_accept[longint];  // T of the acceptance pulse, a cycle after the decode cycle
  bit expected_ec0[longint];
  bit expected_link_reset[longint];

  // statistics of what the model saw
  int seen_triggers[3];
  int seen_off_orbit = 0;
  int seen_ignored = 0;
  int seen_strobe_errors = 0;

  // Nearest codeword by exhaustive distance
  function automatic void decode_word(input logic [7:0] word, output int code, output int distance);
    distance = 9;
    code = 0;
    for (int k = 0; k < 16; k++) begin
      int d;
      d = $countones(word ^ CODEWORD[k]);
      if (d < distance) begin
        distance = d;
        code = k;
      end
    end
  endfunction

  function automatic int modulo(input int value, input int divisor);
    int r;
    r = value % divisor;
    return r < 0 ? r + divisor : r;
  endfunction

  task automatic model_reset_edge();
    model_phase0 = !strobe;
    model_tag = int'(!strobe);
    model_crossings = int'(!strobe);
    model_bcid = int'(!strobe);
    model_previous_bcid = -1;
    model_decode = 0;
    model_word = IDLE_WORD;
    model_source = 0;
    model_latency = 0;
    model_cal_delay = 0;
    model_l1id = 0;
    model_bc0_seen = 0;
    model_inject_armed = 0;
    model_self_pending = 0;
    model_self_tag = 0;
    model_cal.delete();
    model_inject = '0;
    foreach (model_steps[k]) model_steps[k] = 0;
    // the pipeline is emptied
    foreach (expected_trigger[c]) if (c > cycle) expected_trigger.delete(c);
    foreach (expected_accept[c]) if (c > cycle) expected_accept.delete(c);
    foreach (expected_ec0[c]) if (c > cycle) expected_ec0.delete(c);
    foreach (expected_link_reset[c]) if (c > cycle) expected_link_reset.delete(c);
  endtask

  task automatic model_edge();
    int step[COUNTERS];
    bit enter;
    int code;
    int distance;
    bit command_ok;
    bit l1a, bc0, ec0_now, cal, link;
    int bcid_now;
    int due;
    int cal_latency;
    bit refused;
    bit take_external, take_self, take_cal;
    int ignored;
    bit self_hit, self_held;
    model_cal_t kept_cal[$];

    foreach (step[k]) step[k] = 0;
    if (!rst_n) begin
      model_reset_edge();
      cycle++;
      return;
    end

    // phase
    if (strobe != model_phase0) step[COUNT_STROBE_ERROR] = 1;
    enter = !model_phase0 && !strobe;

    // command
    l1a = 0;
    bc0 = 0;
    ec0_now = 0;
    cal = 0;
    link = 0;
    if (model_decode) begin
      decode_word(model_word, code, distance);
      command_ok = distance <= 1;
      if (distance == 1) step[COUNT_COMMAND_CORRECTED] = 1;
      if (distance >= 2) step[COUNT_COMMAND_ERROR] = 1;
      if (command_ok && code >= 8) step[COUNT_COMMAND_RESERVED] = 1;
      if (command_ok && code < 8) begin
        l1a = code == L1A || code == L1A_BC0;
        bc0 = code == BC0 || code == L1A_BC0 || code == BC0_EC0;
        ec0_now = code == EC0 || code == BC0_EC0;
        cal = code == CAL;
        link = code == LINK_RESET;
      end
    end

    // BCID and the orbit check
    bcid_now = bc0 ? 0 : model_bcid;
    if (bc0 && model_bc0_seen && model_previous_bcid != int'(cfg.orbit_length) - 1) begin
      step[COUNT_BC0_OFF_ORBIT] = 1;
    end

    // calibration list, the earliest CAL first among those due together
    due = 0;
    cal_latency = 0;
    refused = 0;
    ignored = 0;
    if (model_decode) begin
      foreach (model_cal[k]) begin
        if (model_cal[k].due == model_tag) begin
          if (due == 0) cal_latency = model_cal[k].latency;
          due++;
        end else begin
          kept_cal.push_back(model_cal[k]);
        end
      end
    end else begin
      kept_cal = model_cal;
    end
    // an L1A due in this crossing has already left its place
    if (cal && model_source == int'(SOURCE_CALIBRATION)) begin
      if (kept_cal.size() >= CAL_CAPACITY) refused = 1;
      else kept_cal.push_back('{(model_tag + 1 + model_cal_delay) % TAG_MODULUS, model_latency});
    end
    model_cal = kept_cal;

    // acceptance
    take_external = l1a && model_source == int'(SOURCE_EXTERNAL);
    take_self = model_decode && model_self_pending && model_source == int'(SOURCE_SELF);
    take_cal = due > 0 && model_source == int'(SOURCE_CALIBRATION);
    ignored = int'(l1a && model_source != int'(SOURCE_EXTERNAL)) +
        int'(model_decode && model_self_pending && model_source != int'(SOURCE_SELF)) + int'(refused) +
        due - int'(take_cal);

    if (take_external || take_self || take_cal) begin
      expected_trigger_t t;
      int age;
      if (take_self) begin
        t.trigger_type = int'(TRIGGER_SELF);
        t.tag = model_self_tag;
      end else begin
        t.trigger_type = take_cal ? int'(TRIGGER_CALIBRATION) : int'(TRIGGER_EXTERNAL);
        t.tag = modulo(model_tag - (take_cal ? cal_latency : model_latency), TAG_MODULUS);
      end
      age = modulo(model_tag - t.tag, TAG_MODULUS);
      t.l1id = model_l1id;
      t.bcid = modulo(bcid_now - age, int'(cfg.orbit_length));
      expected_trigger[cycle+longint'(TRIGGER_DELAY)] = t;
      expected_accept[cycle+1] = t.tag;
      seen_triggers[t.trigger_type]++;
      model_l1id = (model_l1id + 1) % 4096;
    end
    if (ec0_now) begin
      model_l1id = 0;
      expected_ec0[cycle+longint'(TRIGGER_DELAY)] = 1;
    end
    if (link) expected_link_reset[cycle+longint'(TRIGGER_DELAY)] = 1;
    if (bc0) model_bc0_seen = 1;

    // self-trigger holder
    self_hit  = hit_count_valid && cfg.source == SOURCE_SELF && hit_count >= cfg.self_threshold;
    self_held = model_self_pending && !model_decode;
    if (self_hit && self_held) ignored++;
    if (self_hit && !self_held) model_self_tag = int'(hit_count_tag);
    model_self_pending = self_held || self_hit;
    step[COUNT_IGNORED_L1A] = ignored;

    // injection
    if (enter) model_inject = (model_inject_armed || cal) ? cfg.inject_enable : '0;
    model_inject_armed = !enter && (model_inject_armed || cal);

    // counters of the time base
    if (enter) begin
      model_previous_bcid = bcid_now;
      model_bcid = (bcid_now + 1 >= int'(cfg.orbit_length)) ? 0 : bcid_now + 1;
      model_tag = (model_tag + 1) % TAG_MODULUS;
      if (model_crossings < TAG_MODULUS) model_crossings++;
    end else begin
      model_bcid = bcid_now;
    end

    // sample and phase
    model_decode = model_phase0;
    if (model_phase0) begin
      model_word = command;
      model_source = int'(cfg.source);
      model_latency = int'(cfg.latency);
      model_cal_delay = int'(cfg.cal_delay);
    end
    model_phase0 = enter;

    if (upset_now) step[COUNT_TMR_TIMING] = 1;
    model_steps = step;

    seen_off_orbit += step[COUNT_BC0_OFF_ORBIT];
    seen_ignored += step[COUNT_IGNORED_L1A];
    seen_strobe_errors += step[COUNT_STROBE_ERROR];
    cycle++;
  endtask

  always @(posedge clk) model_edge();

  // OUTPUT CHECK
  bit checking = 0;
  bit ignore_tmr_step = 0;
  int cycle_failures = 0;

  function automatic void check_outputs();
    bit ok;
    string why;
    ok  = 1;
    why = "";
    if (timebase.phase0 !== model_phase0 || int'(timebase.tag) != model_tag ||
        int'(timebase.crossings) != model_crossings) begin
      ok = 0;
      why = $sformatf(
          "%s timebase %b/%0d/%0d expected %b/%0d/%0d",
          why,
          timebase.phase0,
          timebase.tag,
          timebase.crossings,
          model_phase0,
          model_tag,
          model_crossings
      );
    end
    if (trigger_valid !== expected_trigger.exists(cycle)) begin
      ok = 0;
      why = $sformatf("%s trigger_valid %b expected %b", why, trigger_valid,
                      expected_trigger.exists(cycle));
    end else if (trigger_valid) begin
      expected_trigger_t t;
      t = expected_trigger[cycle];
      if (int'(trigger.trigger_type) != t.trigger_type || int'(trigger.tag) != t.tag ||
          int'(trigger.l1id) != t.l1id || int'(trigger.bcid) != t.bcid) begin
        ok = 0;
        why = $sformatf(
            "%s trigger type %0d T %0d l1id %0d bcid %0d expected %0d %0d %0d %0d",
            why,
            trigger.trigger_type,
            trigger.tag,
            trigger.l1id,
            trigger.bcid,
            t.trigger_type,
            t.tag,
            t.l1id,
            t.bcid
        );
      end
    end
    if (accepted !== expected_accept.exists(cycle)) begin
      ok  = 0;
      why = $sformatf("%s accepted %b", why, accepted);
    end else if (accepted && (int'(accepted_tag) != expected_accept[cycle])) begin
      ok  = 0;
      why = $sformatf("%s accepted T %0d expected %0d", why, accepted_tag, expected_accept[cycle]);
    end
    if (int'(sampled_latency) != model_latency) begin
      ok  = 0;
      why = $sformatf("%s sampled LATENCY %0d expected %0d", why, sampled_latency, model_latency);
    end
    if (ec0 !== expected_ec0.exists(cycle)) begin
      ok  = 0;
      why = $sformatf("%s ec0 %b", why, ec0);
    end
    if (link_reset !== expected_link_reset.exists(cycle)) begin
      ok  = 0;
      why = $sformatf("%s link_reset %b", why, link_reset);
    end
    if (inject !== model_inject) begin
      ok  = 0;
      why = $sformatf("%s inject %h expected %h", why, inject, model_inject);
    end
    for (int k = 0; k < COUNTERS; k++) begin
      if (k == int'(COUNT_TMR_TIMING) && ignore_tmr_step) continue;
      if (int'(steps[k]) != model_steps[k]) begin
        ok  = 0;
        why = $sformatf("%s step[%0d] %0d expected %0d", why, k, steps[k], model_steps[k]);
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      cycle_failures++;
      if (cycle_failures < 30) $display("FAIL cycle %0d:%s", cycle, why);
    end
    expected_trigger.delete(cycle);
    expected_accept.delete(cycle);
    expected_ec0.delete(cycle);
    expected_link_reset.delete(cycle);
  endfunction

  // STIMULUS
  typedef enum int {
    STROBE_REGULAR,
    STROBE_EARLY,    // one strobe a cycle early, then regular again at the new phase
    STROBE_MISSING,  // one strobe left out
    STROBE_EXTRA,    // a strobe in a phase-1 cycle, the regular one kept
    STROBE_STUCK,    // high for several cycles
    STROBE_NOISE     // random
  } strobe_event_t;

  bit                  strobe_parity = 0;  // regular strobe in cycles with this parity
  strobe_event_t       strobe_event = STROBE_REGULAR;
  int                  strobe_event_cycles = 0;
  logic          [7:0] command_plan                                                    [       $];
  bit                  random_commands = 0;
  int                  error_percent = 0;
  int                  hit_count_percent = 0;
  bit                  hit_count_twice = 0;
  int                  directed_steps                                                  [COUNTERS];
  int                  directed_triggers = 0;
  trigger_t            last_trigger;

  function automatic logic next_strobe();
    logic regular;
    regular = ((cycle % 2) == longint'(strobe_parity));
    if (strobe_event_cycles == 0) return regular;
    // a missing strobe waits for a strobe cycle, an extra one for a cycle without
    if (strobe_event == STROBE_MISSING && !regular) return regular;
    if (strobe_event == STROBE_EXTRA && regular) return regular;
    strobe_event_cycles--;
    case (strobe_event)
      STROBE_EARLY: begin
        strobe_parity = !strobe_parity;
        return !regular;
      end
      STROBE_MISSING: return 1'b0;
      STROBE_EXTRA: return 1'b1;
      STROBE_STUCK: return 1'b1;
      STROBE_NOISE: return 1'($urandom_range(1));
      default: return regular;
    endcase
  endfunction

  function automatic logic [7:0] random_command();
    int pick;
    logic [7:0] word;
    pick = $urandom_range(99);
    if (pick < 40) word = CODEWORD[IDLE];
    else if (pick < 60) word = CODEWORD[L1A];
    else if (pick < 66) word = CODEWORD[BC0];
    else if (pick < 71) word = CODEWORD[EC0];
    else if (pick < 78) word = CODEWORD[CAL];
    else if (pick < 82) word = CODEWORD[LINK_RESET];
    else if (pick < 88) word = CODEWORD[L1A_BC0];
    else if (pick < 92) word = CODEWORD[BC0_EC0];
    else word = CODEWORD[8+$urandom_range(7)];
    if ($urandom_range(99) < error_percent) begin
      word[$urandom_range(7)] ^= 1'b1;
      if ($urandom_range(1) == 1) word[$urandom_range(7)] ^= 1'b1;
    end
    return word;
  endfunction

  // One clock cycle: check what the DUT shows, then drive the inputs it samples at the next edge.
  task automatic tick();
    @(negedge clk);
    #1;
    drive_inputs();
  endtask

  // Outputs are checked at every falling edge; the stimulus changes 1 ns later.
  always @(negedge clk) begin
    if (checking) check_outputs();
    upset_now = 0;
    if (trigger_valid) last_trigger = trigger;
    for (int k = 0; k < COUNTERS; k++) directed_steps[k] += int'(steps[k]);
    directed_triggers += int'(trigger_valid);
  end

  // Inputs of the current cycle. Plan entries go to phase-0 cycles out of reset.
  task automatic drive_inputs();
    strobe = next_strobe();
    if (model_phase0 && rst_n) begin
      if (command_plan.size() > 0) command = command_plan.pop_front();
      else if (random_commands) command = random_command();
      else command = IDLE_WORD;
    end else if (model_phase0) begin
      command = random_commands ? random_command() : IDLE_WORD;
    end else begin
      command = 8'($urandom());  // never sampled
    end
    hit_count_valid = 1'b0;
    if (hit_count_percent > 0 && ($urandom_range(99) < hit_count_percent)) begin
      if (model_phase0 || hit_count_twice) begin
        hit_count_valid = 1'b1;
        hit_count = HIT_COUNT_W'($urandom_range(256));
        hit_count_tag = TAG_W'(model_tag - $urandom_range(4));
      end
    end
  endtask

  // Ticks until the current cycle is phase 1, so the next one is phase 0.
  task automatic wait_phase1();
    tick();
    while (model_phase0) tick();
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  // Runs until the model shows a phase-0 cycle and the command plan is used up.
  task automatic drain();
    while (command_plan.size() > 0) tick();
    ticks(2 * TRIGGER_DELAY + 2);
  endtask

  task automatic clear_directed();
    foreach (directed_steps[k]) directed_steps[k] = 0;
    directed_triggers = 0;
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.latency = 9'd480;
    cfg.window_before = 3'd1;
    cfg.window_after = 3'd1;
    cfg.late_bound = 4'd8;
    cfg.search_late_bound = 4'd8;
    cfg.rate = RATE_1280;
    cfg.source = SOURCE_EXTERNAL;
    cfg.self_threshold = 9'd16;
    cfg.cal_delay = 9'd481;
    cfg.orbit_length = 12'd3564;
    cfg.ring_busy_free = 11'd128;
  endtask

  // Reset for some cycles; the first cycle out of reset is phase 0 or phase 1 as asked, and the
  // first phase-0 cycle after reset carries the given command.
  task automatic reset_release(input int cycles, input bit first_phase0, input logic [7:0] word);
    @(negedge clk);
    #1;
    release_tmr_n = '0;
    drive_inputs();
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    drive_inputs();
    ticks(cycles);
    while (((cycle + 1) % 2 == longint'(strobe_parity)) != first_phase0) tick();
    release_tmr_n = ALL_COPIES;
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    rst_tmr_n = ALL_COPIES;
    command_plan.push_front(word);
    drive_inputs();
    check(timebase.phase0 == first_phase0, "first cycle after reset has the asked phase");
    check(timebase.tag == TAG_W'(first_phase0), "tag of the first cycle after reset");
  endtask

  // RESET FROM THE EDGE
  // The chip's reset comes from a synchronizer, so it changes at the rising edge and not between
  // edges as in the other tests. These registers stand in for its two stages while edge_reset is
  // set, with release_tmr_n one stage ahead of rst_tmr_n.
  bit   edge_reset = 0;
  logic reset_pin = 1'b1;

  always @(posedge clk) begin
    if (edge_reset) begin
      release_tmr_n <= {TMR_COPIES{reset_pin}};
      rst_tmr_n <= release_tmr_n;
      rst_n <= release_tmr_n[0];
    end
  end

  // Releases the pin so that the last reset cycle is a strobe cycle or not. The specification
  // makes the first strobe cycle after it crossing 1, with tag 1 and BCID 1.
  task automatic release_at_edge(input bit last_phase0, output longint first_crossing);
    longint last_reset;
    edge_reset = 1;
    reset_pin  = 1'b0;
    ticks(6);
    // the pin sampled high at the end of this cycle ends reset one cycle later
    while ((((cycle + 1) % 2) == longint'(strobe_parity)) != last_phase0) tick();
    last_reset = cycle + 1;
    first_crossing = last_phase0 ? last_reset + 2 : last_reset + 1;
    reset_pin = 1'b1;
    tick();
    // the command of a strobe in the last reset cycle is ignored
    if (last_phase0) command = CODEWORD[L1A];
    command_plan.push_front(CODEWORD[L1A]);
    while (cycle < first_crossing) tick();
    check(rst_n === 1'b1 && timebase.phase0 === 1'b1, $sformatf(
          "cycle %0d after the last reset cycle %0d is a strobe cycle out of reset",
          first_crossing,
          last_reset
          ));
    check(timebase.tag == TAG_W'(1) && timebase.crossings == CROSSINGS_W'(1), $sformatf(
          "first crossing after reset has tag %0d and crossings %0d, expected 1 and 1",
          timebase.tag,
          timebase.crossings
          ));
    edge_reset = 0;
  endtask

  // UPSETS
  int upset_choice;

  task automatic upset_random_copy();
    int copy;
    int bit_index;
    copy = $urandom_range(TMR_COPIES - 1);
    upset_choice = $urandom_range(8);
    bit_index = $urandom_range(63);
    case (upset_choice)
      0: dut.u_phase.copy_r[copy] ^= 1'b1;
      1: dut.u_count.copy_r[copy][bit_index%$bits(dut.u_count.copy_r[copy])] ^= 1'b1;
      2: dut.u_command.copy_r[copy][bit_index%$bits(dut.u_command.copy_r[copy])] ^= 1'b1;
      3: dut.g_slot[0].u_slot.copy_r[copy][bit_index%SLOT_BITS] ^= 1'b1;
      4: dut.g_slot[3].u_slot.copy_r[copy][bit_index%SLOT_BITS] ^= 1'b1;
      5: dut.u_trigger_bcid.g_pulse[0].u_pulse.copy_r[copy][bit_index%3] ^= 1'b1;
      6: dut.u_trigger_bcid.g_pulse[2].u_pulse.copy_r[copy][bit_index%3] ^= 1'b1;
      7: dut.u_trigger_bcid.g_pulse[4].u_pulse.copy_r[copy][bit_index%3] ^= 1'b1;
      default: dut.g_slot[1].u_slot.copy_r[copy][bit_index%SLOT_BITS] ^= 1'b1;
    endcase
    upset_now = 1;
  endtask

  // Drives one upset at this negedge, between the checks and the inputs of the cycle.
  task automatic tick_with_upset();
    @(negedge clk);
    #1;
    upset_now = 0;
    strobe = next_strobe();
    drive_inputs();
    upset_random_copy();
  endtask

  // TESTS
  task automatic test_reset_and_first_command();
    $display("reset release and a command in the first cycle after reset");
    cfg.latency = 9'd16;
    for (int first_phase0 = 0; first_phase0 < 2; first_phase0++) begin
      clear_directed();
      reset_release(5, first_phase0[0], CODEWORD[L1A]);
      drain();
      check(directed_triggers == 1, "one trigger from the first crossing after reset");
      // the first full crossing has tag 1, so T = 1 - 16 and BCID (1 - 16) mod 3564
      check(
          last_trigger.tag == TAG_W'(1 - 16) && last_trigger.l1id == 0 &&
                last_trigger.bcid == BCID_W'(3564 + 1 - 16),
          $sformatf(
          "first trigger T %0d l1id %0d bcid %0d",
          last_trigger.tag,
          last_trigger.l1id,
          last_trigger.bcid
          ));
    end
  endtask

  task automatic test_reset_exit_at_edge();
    longint first_crossing;
    $display("reset released at the rising edge, the last reset cycle in either phase");
    cfg.latency = 9'd16;
    for (int last_phase0 = 0; last_phase0 < 2; last_phase0++) begin
      clear_directed();
      release_at_edge(last_phase0[0], first_crossing);
      drain();
      check(directed_triggers == 1, $sformatf(
            "one trigger, from crossing 1 only, got %0d (last reset cycle phase %0d)",
            directed_triggers,
            !last_phase0
            ));
      check(
          last_trigger.tag == TAG_W'(1 - 16) && last_trigger.l1id == 0 &&
                last_trigger.bcid == BCID_W'(3564 + 1 - 16),
          $sformatf(
          "trigger of crossing 1: T %0d l1id %0d bcid %0d",
          last_trigger.tag,
          last_trigger.l1id,
          last_trigger.bcid
          ));
      check(directed_steps[COUNT_STROBE_ERROR] == 0 && directed_steps[COUNT_COMMAND_ERROR] == 0,
            "no strobe or command error at the reset exit");
    end
  endtask

  task automatic test_decode_sweep();
    int words = 0;
    $display("decode of every codeword with every single and double bit error");
    cfg.latency = 9'd20;
    cfg.source  = SOURCE_EXTERNAL;
    clear_directed();
    for (int k = 0; k < 16; k++) begin
      command_plan.push_back(CODEWORD[k]);
      for (int a = 0; a < 8; a++) command_plan.push_back(CODEWORD[k] ^ (8'h1 << a));
      for (int a = 0; a < 8; a++) begin
        for (int b = a + 1; b < 8; b++) begin
          command_plan.push_back(CODEWORD[k] ^ (8'h1 << a) ^ (8'h1 << b));
        end
      end
    end
    words = command_plan.size();
    drain();
    check(words == 16 * 37, "sweep size");
    check(directed_steps[COUNT_COMMAND_CORRECTED] == 16 * 8, $sformatf(
          "corrected count %0d", directed_steps[COUNT_COMMAND_CORRECTED]));
    check(directed_steps[COUNT_COMMAND_ERROR] == 16 * 28, $sformatf(
          "error count %0d", directed_steps[COUNT_COMMAND_ERROR]));
    check(directed_steps[COUNT_COMMAND_RESERVED] == 8 * 9, $sformatf(
          "reserved count %0d", directed_steps[COUNT_COMMAND_RESERVED]));
    check(directed_triggers == 2 * 9, $sformatf("L1A triggers %0d", directed_triggers));
    check(directed_steps[COUNT_IGNORED_L1A] == 0, "no ignored L1A in external mode");

    // all-zero and all-one words are errors
    clear_directed();
    command_plan.push_back(8'h00);
    command_plan.push_back(8'hFF);
    drain();
    check(directed_steps[COUNT_COMMAND_ERROR] == 2, "all-zero and all-one words are errors");
  endtask

  task automatic test_orbit();
    $display("BCID with a short orbit, BC0 on and off orbit");
    reset_release(4, 1, IDLE_WORD);
    cfg.orbit_length = 12'd16;
    cfg.latency = 9'd20;
    clear_directed();
    // first BC0 after reset is never off orbit
    ticks(14);
    command_plan.push_back(CODEWORD[BC0]);
    drain();
    check(directed_steps[COUNT_BC0_OFF_ORBIT] == 0, "first BC0 not counted");
    // BC0 with an L1A in the crossing the counter wraps into
    while (!(model_phase0 && model_bcid == 15)) tick();
    tick();
    command_plan.push_back(CODEWORD[L1A_BC0]);
    tick();
    check(model_phase0 && model_bcid == 0, "at the orbit start");
    drain();
    check(directed_steps[COUNT_BC0_OFF_ORBIT] == 0, "BC0 on orbit not counted");
    // (0 - 20) mod 16 = 12
    check(last_trigger.bcid == 12, $sformatf("L1A+BC0 trigger BCID %0d", last_trigger.bcid));
    // off orbit: BC0 at BCID 5
    while (!(model_phase0 && model_bcid == 5)) tick();
    command_plan.push_back(CODEWORD[BC0]);
    command_plan.push_back(CODEWORD[L1A]);
    drain();
    check(directed_steps[COUNT_BC0_OFF_ORBIT] == 1, "BC0 off orbit counted once");
    // the L1A came one crossing after the BC0: BCID 1, (1 - 20) mod 16 = 13
    check(last_trigger.bcid == 13, $sformatf("L1A after BC0 has BCID %0d", last_trigger.bcid));
    // two BC0 in a row, the first after BCID 3
    clear_directed();
    while (!(model_phase0 && model_bcid == 3)) tick();
    command_plan.push_back(CODEWORD[BC0_EC0]);
    command_plan.push_back(CODEWORD[BC0]);
    drain();
    check(directed_steps[COUNT_BC0_OFF_ORBIT] == 2, $sformatf(
          "off-orbit count %0d", directed_steps[COUNT_BC0_OFF_ORBIT]));
    // long orbit, BC0 after a full turn
    cfg.orbit_length = 12'd3564;
    clear_directed();
    while (!(model_phase0 && model_bcid == 0)) tick();
    ticks(2 * 3564 - 1);
    command_plan.push_back(CODEWORD[BC0]);
    tick();
    check(model_phase0 && model_bcid == 0, "full orbit of 3564");
    drain();
    check(directed_steps[COUNT_BC0_OFF_ORBIT] == 0, "BC0 after a full orbit of 3564");
    // largest orbit: an L1A in the wrap crossing, (0 - 20) mod 4095 = 4075
    cfg.orbit_length = 12'd4095;
    while (!(model_phase0 && model_bcid == 4094)) tick();
    tick();
    command_plan.push_back(CODEWORD[L1A]);
    drain();
    check(last_trigger.bcid == 4075, $sformatf("orbit 4095 wrap, BCID %0d", last_trigger.bcid));
    cfg.orbit_length = 12'd3564;
  endtask

  task automatic test_l1id_ec0();
    $display("L1ID numbering and EC0 in the crossing of a trigger");
    reset_release(3, 0, IDLE_WORD);
    cfg.latency  = 9'd16;
    cfg.source   = SOURCE_EXTERNAL;
    command_plan = '{CODEWORD[L1A], CODEWORD[L1A], CODEWORD[EC0], CODEWORD[L1A], CODEWORD[L1A]};
    drain();
    check(last_trigger.l1id == 1, $sformatf("L1ID after EC0 and two L1A: %0d", last_trigger.l1id));

    // calibration trigger falling due in the crossing of an EC0
    cfg.source = SOURCE_CALIBRATION;
    cfg.cal_delay = 9'd16;
    cfg.inject_enable = {PIXELS / 16{16'hA5C3}};
    clear_directed();
    command_plan.push_back(CODEWORD[L1A]);  // ignored in this mode
    command_plan.push_back(CODEWORD[CAL]);
    // CAL in crossing c: L1A due in c + 1 + 16, that is 17 plan entries later
    for (int k = 0; k < 16; k++) command_plan.push_back(IDLE_WORD);
    command_plan.push_back(CODEWORD[BC0_EC0]);
    command_plan.push_back(CODEWORD[CAL]);
    for (int k = 0; k < 20; k++) command_plan.push_back(IDLE_WORD);
    drain();
    check(directed_triggers == 2, $sformatf("two calibration triggers, %0d", directed_triggers));
    check(directed_steps[COUNT_IGNORED_L1A] == 1, "external L1A ignored in calibration mode");
    check(last_trigger.l1id == 0 && last_trigger.trigger_type == TRIGGER_CALIBRATION, $sformatf(
          "trigger after the EC0 crossing numbered 0, got %0d", last_trigger.l1id));

    // self-trigger accepted in the crossing of an EC0
    cfg.source = SOURCE_SELF;
    cfg.self_threshold = 9'd10;
    command_plan = '{IDLE_WORD, IDLE_WORD};
    drain();
    clear_directed();
    wait_phase1();
    // count presented in phase 0, accepted in the decode cycle that follows, with the EC0
    @(negedge clk);
    #1;
    strobe = next_strobe();
    command = CODEWORD[EC0];
    hit_count_valid = 1'b1;
    hit_count = 9'd10;
    hit_count_tag = TAG_W'(model_tag - 2);
    tick();
    hit_count_valid = 1'b0;
    command_plan = '{CODEWORD[IDLE], CODEWORD[IDLE]};
    drain();
    check(directed_triggers == 1 && last_trigger.trigger_type == TRIGGER_SELF, "self trigger");
    check(last_trigger.l1id == 1, $sformatf(
          "self trigger numbered before the EC0, l1id %0d", last_trigger.l1id));
    // the next self-trigger takes L1ID 0
    wait_phase1();
    @(negedge clk);
    #1;
    drive_inputs();
    hit_count_valid = 1'b1;
    hit_count = 9'd200;
    hit_count_tag = TAG_W'(model_tag - 1);
    drain();
    check(last_trigger.l1id == 0 && directed_triggers == 2, $sformatf(
          "self trigger after the EC0 numbered %0d", last_trigger.l1id));
    check(directed_steps[COUNT_IGNORED_L1A] == 0, "nothing ignored");
    cfg.source = SOURCE_EXTERNAL;
  endtask

  task automatic test_sources();
    $display("trigger T and BCID for each source over random orbits and ages");
    for (int round = 0; round < 60; round++) begin
      cfg.orbit_length = 12'($urandom_range(16, 4095));
      if (round % 2 == 0) cfg.orbit_length = 12'($urandom_range(16, 40));
      cfg.latency = 9'($urandom_range(16, 480));
      cfg.cal_delay = 9'($urandom_range(16, 511));
      cfg.inject_enable = {8{32'($urandom())}};
      cfg.self_threshold = 9'($urandom_range(1, 256));
      case (round % 3)
        0: cfg.source = SOURCE_EXTERNAL;
        1: cfg.source = SOURCE_SELF;
        default: cfg.source = SOURCE_CALIBRATION;
      endcase
      random_commands = 1;
      error_percent = 0;
      hit_count_percent = 45;
      ticks(200);
      // self-trigger ages over the whole tag range
      if (cfg.source == SOURCE_SELF) begin
        for (int k = 0; k < 40; k++) begin
          @(negedge clk);
          #1;
          strobe = next_strobe();
          command = model_phase0 ? random_command() : 8'($urandom());
          hit_count_valid = model_phase0;
          hit_count = 9'd256;
          hit_count_tag = TAG_W'($urandom());
        end
      end
      random_commands   = 0;
      hit_count_percent = 0;
      ticks(cfg.source == SOURCE_CALIBRATION ? 1100 : 20);
    end
    check(
        seen_triggers[TRIGGER_EXTERNAL] > 100 && seen_triggers[TRIGGER_SELF] > 100 &&
              seen_triggers[TRIGGER_CALIBRATION] > 20,
        $sformatf(
        "triggers of each source %0d %0d %0d", seen_triggers[0], seen_triggers[1], seen_triggers[2]
        ));
    cfg.orbit_length = 12'd3564;
    cfg.source = SOURCE_EXTERNAL;
  endtask

  task automatic test_calibration_queue();
    $display("calibration queue: five CAL in a row, a mode change, a shortened delay");
    reset_release(3, 1, IDLE_WORD);
    cfg.source = SOURCE_CALIBRATION;
    cfg.latency = 9'd100;
    cfg.cal_delay = 9'd40;
    cfg.inject_enable = {PIXELS{1'b1}};
    clear_directed();
    repeat (5) command_plan.push_back(CODEWORD[CAL]);
    ticks(120);
    drain();
    check(directed_triggers == 4, $sformatf("four calibration triggers, %0d", directed_triggers));
    check(directed_steps[COUNT_IGNORED_L1A] == 1, "fifth CAL refused and counted");
    // a source change before the internal L1A falls due
    clear_directed();
    command_plan.push_back(CODEWORD[CAL]);
    ticks(20);
    cfg.source = SOURCE_EXTERNAL;
    ticks(100);
    check(directed_triggers == 0 && directed_steps[COUNT_IGNORED_L1A] == 1,
          "calibration L1A due in external mode is dropped and counted");
    // two CAL whose L1As fall due in one crossing: delay 40 from crossing a, 30 from a + 10
    cfg.source = SOURCE_CALIBRATION;
    cfg.cal_delay = 9'd40;
    clear_directed();
    command_plan.push_back(CODEWORD[CAL]);
    while (command_plan.size() > 0) tick();
    tick();
    cfg.cal_delay = 9'd30;
    for (int k = 0; k < 9; k++) command_plan.push_back(IDLE_WORD);
    command_plan.push_back(CODEWORD[CAL]);
    ticks(200);
    check(directed_triggers == 1 && directed_steps[COUNT_IGNORED_L1A] == 1,
          "two L1As due in one crossing give one trigger and one count");
    // CAL in external mode drives injection only
    cfg.source = SOURCE_EXTERNAL;
    clear_directed();
    command_plan.push_back(CODEWORD[CAL]);
    ticks(1100);
    check(directed_triggers == 0 && directed_steps[COUNT_IGNORED_L1A] == 0,
          "CAL outside calibration mode schedules nothing");
  endtask

  // Sends a CAL and returns its crossing and BCID once it has been sampled, so settings may
  // change as soon as it returns.
  task automatic send_cal(output int crossing, output int bcid);
    command_plan.push_back(CODEWORD[CAL]);
    while (command_plan.size() > 0) tick();
    crossing = model_tag;
    bcid = model_bcid;
    tick();
  endtask

  task automatic test_calibration_latency();
    int cal_crossing;
    int cal_bcid;
    int early_crossing;
    int early_bcid;
    int expected_tag;
    int expected_bcid;
    $display("calibration trigger keeps the LATENCY of its CAL across LATENCY writes");
    reset_release(3, 1, IDLE_WORD);
    cfg.source = SOURCE_CALIBRATION;
    cfg.orbit_length = 12'd3564;
    cfg.inject_enable = '0;

    // LATENCY lowered from 480 to 100 about 300 crossings after the CAL
    cfg.latency = 9'd480;
    cfg.cal_delay = 9'd511;
    ticks(20);
    clear_directed();
    send_cal(cal_crossing, cal_bcid);
    ticks(600);
    cfg.latency = 9'd100;
    ticks(2 * (512 - 300) + 2 * TRIGGER_DELAY + 20);
    expected_tag  = modulo(cal_crossing + 1 + 511 - 480, TAG_MODULUS);
    expected_bcid = modulo(cal_bcid + 1 + 511 - 480, 3564);
    check(directed_triggers == 1 && last_trigger.trigger_type == TRIGGER_CALIBRATION, $sformatf(
          "one calibration trigger after the LATENCY write, %0d", directed_triggers));
    check(int'(last_trigger.tag) == expected_tag && int'(last_trigger.bcid) == expected_bcid,
          $sformatf(
          "LATENCY 480 of the CAL: T %0d BCID %0d, expected %0d %0d",
          last_trigger.tag,
          last_trigger.bcid,
          expected_tag,
          expected_bcid
          ));

    // raised from 16 to 480 while the CAL waits, so T lies after the CAL
    cfg.latency   = 9'd16;
    cfg.cal_delay = 9'd200;
    clear_directed();
    send_cal(cal_crossing, cal_bcid);
    ticks(40);
    cfg.latency = 9'd480;
    ticks(2 * 200 + 2 * TRIGGER_DELAY + 20);
    expected_tag = modulo(cal_crossing + 1 + 200 - 16, TAG_MODULUS);
    check(directed_triggers == 1 && int'(last_trigger.tag) == expected_tag, $sformatf(
          "LATENCY 16 of the CAL: T %0d, expected %0d", last_trigger.tag, expected_tag));

    // Two L1As due in one crossing, the later CAL in the slot freed by an earlier trigger. The
    // trigger takes the LATENCY of the earlier CAL, and the other L1A is ignored.
    clear_directed();
    cfg.latency   = 9'd50;
    cfg.cal_delay = 9'd100;
    send_cal(cal_crossing, cal_bcid);
    cfg.latency   = 9'd60;
    cfg.cal_delay = 9'd200;
    send_cal(early_crossing, early_bcid);
    ticks(2 * 110);
    check(directed_triggers == 1, $sformatf(
          "first calibration trigger out before the third CAL, %0d", directed_triggers));
    wait_phase1();
    cfg.latency   = 9'd70;
    cfg.cal_delay = 9'(modulo(early_crossing + 199 - model_tag, TAG_MODULUS));
    send_cal(cal_crossing, cal_bcid);
    check(modulo(cal_crossing + 1 + int'(cfg.cal_delay), TAG_MODULUS) == modulo(
          early_crossing + 1 + 200, TAG_MODULUS), "third CAL due with the second");
    ticks(2 * 200);
    expected_tag  = modulo(early_crossing + 1 + 200 - 60, TAG_MODULUS);
    expected_bcid = modulo(early_bcid + 1 + 200 - 60, 3564);
    check(directed_triggers == 2 && directed_steps[COUNT_IGNORED_L1A] == 1, $sformatf(
          "two L1As in one crossing: %0d triggers, %0d ignored",
          directed_triggers,
          directed_steps[COUNT_IGNORED_L1A]
          ));
    check(int'(last_trigger.tag) == expected_tag && int'(last_trigger.bcid) == expected_bcid,
          $sformatf(
          "earlier CAL's LATENCY 60: T %0d BCID %0d, expected %0d %0d",
          last_trigger.tag,
          last_trigger.bcid,
          expected_tag,
          expected_bcid
          ));
    cfg.latency = 9'd480;
    cfg.cal_delay = 9'd481;
    cfg.source = SOURCE_EXTERNAL;
  endtask

  task automatic test_calibration_reuse();
    int cal_crossing;
    int cal_bcid;
    int first_crossing;
    int expected_tag;
    $display("CAL in the crossing where a full queue's first L1A falls due");
    cfg.source = SOURCE_CALIBRATION;
    cfg.latency = 9'd100;
    cfg.cal_delay = 9'd40;
    cfg.inject_enable = '0;
    ticks(20);
    clear_directed();
    send_cal(first_crossing, cal_bcid);
    repeat (3) send_cal(cal_crossing, cal_bcid);
    while (model_tag != modulo(first_crossing + 40, TAG_MODULUS)) tick();
    wait_phase1();
    cfg.latency = 9'd200;
    send_cal(cal_crossing, cal_bcid);
    check(cal_crossing == modulo(first_crossing + 41, TAG_MODULUS),
          "fifth CAL in the due crossing of the first");
    ticks(2 * 60);
    expected_tag = modulo(cal_crossing + 41 - 200, TAG_MODULUS);
    check(directed_triggers == 5 && directed_steps[COUNT_IGNORED_L1A] == 0, $sformatf(
          "fifth CAL takes the place freed in its crossing: %0d triggers, %0d ignored",
          directed_triggers,
          directed_steps[COUNT_IGNORED_L1A]
          ));
    check(int'(last_trigger.tag) == expected_tag, $sformatf(
          "fifth trigger T %0d, expected %0d", last_trigger.tag, expected_tag));
    cfg.latency = 9'd480;
    cfg.cal_delay = 9'd481;
    cfg.source = SOURCE_EXTERNAL;
  endtask

  task automatic test_strobe_errors();
    strobe_event_t events[5] = '{
        STROBE_EARLY,
        STROBE_MISSING,
        STROBE_EXTRA,
        STROBE_STUCK,
        STROBE_NOISE
    };
    $display("strobe errors");
    cfg.source = SOURCE_EXTERNAL;
    cfg.latency = 9'd16;
    random_commands = 1;
    for (int round = 0; round < 40; round++) begin
      int errors_before;
      errors_before = seen_strobe_errors;
      ticks($urandom_range(10, 30));
      strobe_event = events[round%5];
      strobe_event_cycles = (strobe_event == STROBE_STUCK || strobe_event == STROBE_NOISE) ?
          $urandom_range(2, 9) : 1;
      ticks(30);
      if (strobe_event != STROBE_NOISE)
        check(seen_strobe_errors > errors_before, $sformatf(
              "strobe error counted, event %s", strobe_event.name()));
      while (strobe_event_cycles > 0) tick();
      ticks(10);
    end
    random_commands = 0;
    drain();
    check(directed_steps[COUNT_STROBE_ERROR] == seen_strobe_errors, "strobe error totals");
  endtask

  task automatic test_reset_under_traffic();
    $display("reset in mid-traffic and a single reset chain held");
    random_commands = 1;
    error_percent = 5;
    hit_count_percent = 30;
    for (int round = 0; round < 30; round++) begin
      cfg.source = source_e'($urandom_range(2));
      cfg.cal_delay = 9'($urandom_range(16, 60));
      cfg.latency = 9'($urandom_range(16, 480));
      ticks($urandom_range(20, 200));
      release_tmr_n = '0;
      @(negedge clk);
      #1;
      rst_n = 1'b0;
      rst_tmr_n = '0;
      drive_inputs();
      ticks($urandom_range(1, 6));
      // release with one chain a cycle late, as after an upset in its synchronizer
      release_tmr_n = ALL_COPIES;
      if (round % 2 == 1) release_tmr_n[$urandom_range(2)] = 1'b0;
      @(negedge clk);
      #1;
      rst_n = 1'b1;
      rst_tmr_n = release_tmr_n;
      release_tmr_n = ALL_COPIES;
      ignore_tmr_step = 1;
      drive_inputs();
      tick();
      rst_tmr_n = ALL_COPIES;
      ticks(3);
      ignore_tmr_step = 0;
    end
    random_commands = 0;
    error_percent = 0;
    hit_count_percent = 0;
    drain();
  endtask

  task automatic test_upsets();
    $display("upsets in every triplicated register under traffic");
    random_commands = 1;
    hit_count_percent = 30;
    cfg.source = SOURCE_CALIBRATION;
    cfg.cal_delay = 9'd20;
    for (int round = 0; round < 600; round++) begin
      if (round == 200) cfg.source = SOURCE_EXTERNAL;
      if (round == 400) cfg.source = SOURCE_SELF;
      ticks($urandom_range(2, 6));
      tick_with_upset();
    end
    random_commands   = 0;
    hit_count_percent = 0;
    drain();
  endtask

  task automatic test_random();
    $display("random traffic with bit errors, setting changes and a self-trigger count stream");
    random_commands = 1;
    error_percent = 8;
    hit_count_percent = 40;
    for (int round = 0; round < 400; round++) begin
      if ($urandom_range(3) == 0) cfg.source = source_e'($urandom_range(2));
      if ($urandom_range(3) == 0) cfg.latency = 9'($urandom_range(16, 480));
      if ($urandom_range(3) == 0) cfg.cal_delay = 9'($urandom_range(16, 511));
      if ($urandom_range(7) == 0) cfg.orbit_length = 12'($urandom_range(16, 4095));
      if ($urandom_range(3) == 0) cfg.self_threshold = 9'($urandom_range(1, 256));
      if ($urandom_range(3) == 0) cfg.inject_enable = {8{32'($urandom())}};
      hit_count_twice = $urandom_range(9) == 0;
      if ($urandom_range(29) == 0) begin
        strobe_event = STROBE_EARLY;
        strobe_event_cycles = 1;
      end
      ticks($urandom_range(50, 400));
      while (strobe_event_cycles > 0) tick();
    end
    random_commands = 0;
    error_percent = 0;
    hit_count_percent = 0;
    hit_count_twice = 0;
    drain();
  endtask

  initial begin
    void'($urandom(SEED));
    set_defaults();
    rst_n = 1'b0;
    rst_tmr_n = '0;
    release_tmr_n = '0;
    strobe = 1'b0;
    command = IDLE_WORD;
    hit_count_valid = 1'b0;
    hit_count = '0;
    hit_count_tag = '0;
    ticks(4);
    checking = 1;

    test_reset_and_first_command();
    test_reset_exit_at_edge();
    test_decode_sweep();
    test_orbit();
    test_l1id_ec0();
    test_sources();
    test_calibration_queue();
    test_calibration_latency();
    test_calibration_reuse();
    test_strobe_errors();
    test_reset_under_traffic();
    test_upsets();
    test_random();

    $display(
        "model saw %0d external, %0d self, %0d calibration triggers, %0d off-orbit BC0, %0d ignored",
        seen_triggers[0], seen_triggers[1], seen_triggers[2], seen_off_orbit, seen_ignored);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
