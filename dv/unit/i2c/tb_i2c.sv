module tb_i2c;

  timeunit 1ns; timeprecision 10ps;

  import fv_pkg::*;

  import "DPI-C" function int fv_header(input string name);
  import "DPI-C" function int fv_header_address(
    input string name,
    input int index
  );

  localparam real CLOCK_PERIOD = 12.5;
  localparam int SEED = 97;
  localparam logic [2:0] PINS = 3'b101;
  localparam int HOLD_CROSSINGS = 1024;

  // REGISTER MAP OF THE SPECIFICATION
  typedef struct {
    string name;     // header prefix of the field
    int    address;
    int    shift;
    int    width;
    int    low;
    int    high;
    int    reset;
  } field_t;

  localparam int FIELDS = 10;
  localparam int F_LATENCY = 0;
  localparam int F_BEFORE = 1;
  localparam int F_AFTER = 2;
  localparam int F_LATE_BOUND = 3;
  localparam int F_RATE = 4;
  localparam int F_SOURCE = 5;
  localparam int F_THRESHOLD = 6;
  localparam int F_CAL_DELAY = 7;
  localparam int F_ORBIT = 8;
  localparam int F_BUSY_FREE = 9;

  field_t field[FIELDS];

  task automatic fill_map();
    field[F_LATENCY] = '{"FV_ROC_LATENCY", 1, 0, 9, 16, 480, 480};
    field[F_BEFORE] = '{"FV_ROC_WINDOW_BEFORE", 2, 0, 3, 0, 7, 1};
    field[F_AFTER] = '{"FV_ROC_WINDOW_AFTER", 2, 4, 3, 0, 7, 1};
    field[F_LATE_BOUND] = '{"FV_ROC_LATE_BOUND", 3, 0, 4, 0, 15, 8};
    field[F_RATE] = '{"FV_ROC_LINK_RATE", 4, 0, 2, 0, 2, 2};
    field[F_SOURCE] = '{"FV_ROC_TRIGGER_SOURCE", 5, 0, 2, 0, 2, 0};
    field[F_THRESHOLD] = '{"FV_ROC_SELF_THRESHOLD", 6, 0, 9, 1, 256, 16};
    field[F_CAL_DELAY] = '{"FV_ROC_CAL_DELAY", 7, 0, 9, 16, 511, 481};
    field[F_ORBIT] = '{"FV_ROC_ORBIT_LENGTH", 8, 0, 12, 16, 4095, 3564};
    field[F_BUSY_FREE] = '{"FV_ROC_RING_BUSY_FREE", 9, 0, 11, 0, 1024, 128};
  endtask

  localparam int A_CHIP_ID = 'h0000;
  localparam int A_CLEAR = 'h000A;
  localparam int A_STATUS = 'h000B;
  localparam int A_SEARCH = 'h000C;
  localparam int A_MASK = 'h0010;
  localparam int A_INJECT = 'h0020;
  localparam int A_COUNTER = 'h0040;
  localparam int A_LOST = 'h0100;
  localparam int CHIP_ID_VALUE = 'hF5C0;

  // DUT
  logic                              clk = 1'b0;
  logic                              rst_n;
  logic        [TMR_COPIES-1:0]      rst_tmr_n;
  timebase_t                         timebase;
  logic        [           2:0]      pins;
  wire                               scl;
  wire                               sda;
  logic                              sda_oe;
  count_sums_t                       count_steps;
  logic        [    PIXELS-1:0][7:0] lost_count;
  logic                              lost_clear;
  logic                              busy;
  config_t                           cfg;

  logic                              master_scl_low = 1'b0;
  logic                              master_sda_low = 1'b0;
  logic                              spike_scl = 1'b0;
  logic                              spike_sda = 1'b0;

  assign scl = !master_scl_low ^ spike_scl;
  assign sda = !(master_sda_low || sda_oe) ^ spike_sda;

  fv_config dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rst_tmr_n  (rst_tmr_n),
      .i_timebase   (timebase),
      .i_i2c_address(pins),
      .i_scl        (scl),
      .i_sda        (sda),
      .o_sda_oe     (sda_oe),
      .i_count_steps(count_steps),
      .i_lost_count (lost_count),
      .o_lost_clear (lost_clear),
      .i_busy       (busy),
      .o_config     (cfg)
  );

  always #(CLOCK_PERIOD / 2) clk = ~clk;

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
  longint       cycle = 0;
  int           model_field                                        [  FIELDS];
  int           model_mask                                         [      16];
  int           model_inject                                       [      16];
  int           model_counter                                      [COUNTERS];
  int           model_step_r                                       [COUNTERS];
  bit     [4:0] model_sticky;
  bit           model_clear_counters;
  bit           model_clear_sticky;
  bit           model_lost_clear;
  int           model_search;  // search late bound
  int           model_held;  // largest bound kept after a lowering
  bit           model_holding;
  int           model_hold_crossings;
  int           model_pointer;
  bit           upset_now = 0;
  bit           chain_held = 0;  // one copy is held in reset

  typedef struct {
    int address;
    int data;
  } write_t;

  write_t expected_writes       [$];
  int     expected_reads        [$];
  int     unexpected_writes = 0;
  int     writes_seen = 0;
  int     captures = 0;

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  task automatic model_reset();
    foreach (model_field[k]) model_field[k] = field[k].reset;
    foreach (model_mask[k]) model_mask[k] = 0;
    foreach (model_inject[k]) model_inject[k] = 0;
    foreach (model_counter[k]) model_counter[k] = 0;
    foreach (model_step_r[k]) model_step_r[k] = 0;
    model_sticky = '0;
    model_clear_counters = 0;
    model_clear_sticky = 0;
    model_lost_clear = 0;
    model_search = field[F_LATE_BOUND].reset;
    model_held = 0;
    model_holding = 0;
    model_hold_crossings = 0;
  endtask

  function automatic int model_read(input int address);
    int value;
    value = 0;
    for (int k = 0; k < FIELDS; k++) begin
      if (field[k].address == address) value |= model_field[k] << field[k].shift;
    end
    if (address == A_CHIP_ID) value = CHIP_ID_VALUE;
    if (address == A_STATUS) value = int'(model_sticky) | (int'(busy) << 8);
    if (address == A_SEARCH) value = model_search;
    if (address >= A_MASK && address < A_MASK + 16) value = model_mask[address-A_MASK];
    if (address >= A_INJECT && address < A_INJECT + 16) value = model_inject[address-A_INJECT];
    if (address >= A_COUNTER && address < A_COUNTER + COUNTERS) begin
      value = model_counter[address-A_COUNTER];
    end
    if (address >= A_LOST && address < A_LOST + PIXELS) value = int'(lost_count[address-A_LOST]);
    return value;
  endfunction

  task automatic model_write(input int address, input int data);
    for (int k = 0; k < FIELDS; k++) begin
      if (field[k].address == address) begin
        int value;
        value = (data >> field[k].shift) & ((1 << field[k].width) - 1);
        value = clamp(value, field[k].low, field[k].high);
        model_field[k] = value;
      end
    end
    if (address >= A_MASK && address < A_MASK + 16) model_mask[address-A_MASK] = data;
    if (address >= A_INJECT && address < A_INJECT + 16) model_inject[address-A_INJECT] = data;
    if (address == A_CLEAR) begin
      model_clear_counters = data[0];
      model_lost_clear = data[1];
      model_clear_sticky = data[2];
    end
  endtask

  task automatic model_edge();
    int next_counter[COUNTERS];
    bit [4:0] next_sticky;
    int late_bound_before;
    int search_before;

    if (!rst_n) begin
      model_reset();
      cycle++;
      return;
    end

    // read capture of this cycle
    if (dut.u_target.state_r.loading) begin
      expected_reads.push_back(model_read(model_pointer));
      model_pointer = (model_pointer + 1) & 'hFFFF;
      captures++;
    end

    // counters and sticky bits from the registered steps
    for (int k = 0; k < COUNTERS; k++) begin
      next_counter[k] = model_clear_counters ? 0 :
          clamp(model_counter[k] + model_step_r[k], 0, 'hFFFF);
    end
    next_sticky[0] = model_step_r[COUNT_BC0_OFF_ORBIT] != 0;
    next_sticky[1] = model_step_r[COUNT_STROBE_ERROR] != 0;
    next_sticky[2] = model_step_r[COUNT_COMMAND_ERROR] != 0;
    next_sticky[3] = (model_step_r[1] | model_step_r[3] | model_step_r[5] | model_step_r[7]) != 0;
    next_sticky[4] = 0;
    for (int k = 11; k <= 16; k++) if (model_step_r[k] != 0) next_sticky[4] = 1;
    model_sticky  = model_clear_sticky ? '0 : (model_sticky | next_sticky);
    model_counter = next_counter;
    for (int k = 0; k < COUNTERS; k++) model_step_r[k] = int'(count_steps[k]);
    if (upset_now || chain_held) model_step_r[COUNT_TMR_CONFIG] += 1;

    // clear pulses last one cycle
    model_clear_counters = 0;
    model_clear_sticky = 0;
    model_lost_clear = 0;

    // register write of this cycle
    late_bound_before = model_field[F_LATE_BOUND];
    search_before = model_search;
    if (dut.write) begin
      writes_seen++;
      if (expected_writes.size() == 0) begin
        unexpected_writes++;
        $display("FAIL unexpected write %h = %h", dut.address, dut.write_data);
      end else begin
        write_t w;
        w = expected_writes.pop_front();
        check(int'(dut.address) == w.address && int'(dut.write_data) == w.data, $sformatf(
              "write %h = %h, expected %h = %h", dut.address, dut.write_data, w.address, w.data));
        model_write(w.address, w.data);
        model_pointer = (w.address + 1) & 'hFFFF;
      end
    end

    // search late bound: a lowering keeps the bound in force until 1,024 crossings have passed
    if (model_field[F_LATE_BOUND] < late_bound_before) begin
      model_holding = 1;
      model_held = search_before;
      model_hold_crossings = 0;
    end else if (model_holding && timebase.phase0) begin
      model_hold_crossings++;
      if (model_hold_crossings == HOLD_CROSSINGS) model_holding = 0;
    end
    model_search = model_field[F_LATE_BOUND];
    if (model_holding && model_held > model_search) model_search = model_held;
    cycle++;
  endtask

  always @(posedge clk) model_edge();

  // CYCLE CHECK
  // The configuration must equal the model in every cycle, so an outvoted upset cannot show.
  bit checking = 0;
  int config_failures = 0;

  function automatic bit config_matches(output string why);
    why = "";
    if (int'(cfg.latency) != model_field[F_LATENCY]) why = {why, " latency"};
    if (int'(cfg.window_before) != model_field[F_BEFORE]) why = {why, " before"};
    if (int'(cfg.window_after) != model_field[F_AFTER]) why = {why, " after"};
    if (int'(cfg.late_bound) != model_field[F_LATE_BOUND]) why = {why, " late_bound"};
    if (int'(cfg.rate) != model_field[F_RATE]) why = {why, " rate"};
    if (int'(cfg.source) != model_field[F_SOURCE]) why = {why, " source"};
    if (int'(cfg.self_threshold) != model_field[F_THRESHOLD]) why = {why, " threshold"};
    if (int'(cfg.cal_delay) != model_field[F_CAL_DELAY]) why = {why, " cal_delay"};
    if (int'(cfg.orbit_length) != model_field[F_ORBIT]) why = {why, " orbit"};
    if (int'(cfg.ring_busy_free) != model_field[F_BUSY_FREE]) why = {why, " busy_free"};
    if (int'(cfg.search_late_bound) != model_search) begin
      why = $sformatf("%s search %0d expected %0d", why, cfg.search_late_bound, model_search);
    end
    for (int c = 0; c < 16; c++) begin
      if (int'(cfg.pixel_mask[c*16+:16]) != model_mask[c]) why = {why, " mask"};
      if (int'(cfg.inject_enable[c*16+:16]) != model_inject[c]) why = {why, " inject"};
    end
    if (lost_clear !== model_lost_clear) why = {why, " lost_clear"};
    return why == "";
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      string why;
      if (!config_matches(why)) begin
        failed++;
        config_failures++;
        if (config_failures < 20) $display("FAIL cycle %0d: configuration%s", cycle, why);
      end else begin
        passed++;
      end
    end
  end

  // The target may change SDA only while SCL is low.
  realtime last_sda_change = 0;
  int      sda_violations = 0;

  always @(sda_oe) begin
    last_sda_change = $realtime;
    if (scl && rst_n && checking) begin
      sda_violations++;
      if (sda_violations < 10)
        $display("FAIL %0t: SDA changed by the target while SCL high", $time);
    end
  end

  // TIME BASE AND STEP STIMULUS
  // Inputs change just after the rising edge, so tests may set these variables at any time.
  bit random_steps = 0;
  int step_counter = -1;  // counter stepped in every cycle, or -1
  int step_size = 1;
  bit sum_sources = 0;
  count_steps_t source_steps[COUNT_SOURCES];  // steps of each unit, added up as at the top level
  int phase_period = 2;  // cycles per crossing
  int phase_count = 0;

  always @(posedge clk) begin
    #1;
    phase_count = (phase_count + 1) % phase_period;
    timebase.phase0 = phase_count == 0;
    count_steps = '0;
    if (random_steps) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if ($urandom_range(15) == 0) count_steps[k] = COUNT_SUM_W'($urandom_range(15));
      end
    end
    if (step_counter >= 0) count_steps[step_counter] = COUNT_SUM_W'(step_size);
    if (sum_sources) begin
      foreach (source_steps[source]) begin
        for (int k = 0; k < COUNTERS; k++) begin
          count_steps[k] += COUNT_SUM_W'(source_steps[source][k]);
        end
      end
    end
  end

  // I2C MASTER
  typedef struct {
    string   name;
    realtime low;
    realtime high;
    realtime setup;
    realtime start_hold;
    realtime start_setup;
    realtime stop_setup;
    realtime free;
  } bus_timing_t;

  bus_timing_t STANDARD = '{"standard", 4700, 4000, 250, 4000, 4700, 4000, 4700};
  bus_timing_t FAST = '{"fast", 1300, 600, 100, 600, 600, 600, 1300};
  bus_timing_t FAST_PLUS = '{"fast-mode plus", 500, 260, 50, 260, 260, 260, 500};
  bus_timing_t bus;
  bit          random_hold = 1;  // SDA changes anywhere in the low phase, down to 0 hold
  realtime     fall_skew = 0;  // SCL reaches the target this late after it is pulled low
  bit          spikes = 0;

  // The bus is driven by one engine process that runs lists of operations, so the bit-level
  // code exists once however many transfers the tests make.
  typedef enum int {
    OP_START,
    OP_RESTART,
    OP_STOP,
    OP_SEND,     // byte, result 1 when acknowledged
    OP_BITS,     // the top bits of a byte, no acknowledge
    OP_RECEIVE,  // byte to the result, acknowledged when value is 1
    OP_EXPECT_WRITE,
    OP_POINTER
  } op_kind_t;

  typedef struct {
    op_kind_t kind;
    int       value;
    int       bits;
    int       address;
  } bus_op_t;

  function automatic bus_op_t op(input op_kind_t kind, input int value = 0, input int bits = 8,
                                 input int address = 0);
    bus_op_t result;
    result.kind = kind;
    result.value = value;
    result.bits = bits;
    result.address = address;
    return result;
  endfunction

  bus_op_t engine_ops       [$];
  int      engine_results   [$];
  bit      engine_start = 0;
  bit      engine_done = 0;

  task automatic execute(input bus_op_t ops[$], output int results[$]);
    engine_ops = ops;
    engine_results.delete();
    engine_done  = 0;
    engine_start = 1;
    wait (engine_done);
    results = engine_results;
  endtask

  // Master drives (drive = 1) or releases SDA for one clock and returns what SDA showed.
  task automatic clock_bit(input bit drive, input bit value, output bit sampled);
    realtime change;
    change = random_hold ? $urandom_range(int'(bus.low - bus.setup)) : 0;
    #(change);
    master_sda_low = drive && !value;
    #(bus.low - change);
    if (!drive && checking) begin
      check($realtime - last_sda_change >= bus.setup, "target data set up before SCL rises");
    end
    master_scl_low = 1'b0;
    if (spikes) begin
      // 40 ns spike on SCL in its high phase, below the 50 ns the filter rejects
      #(bus.high / 4);
      spike_scl = 1'b1;
      #40;
      spike_scl = 1'b0;
      #(bus.high / 4 - 40);
    end else begin
      #(bus.high / 2);
    end
    sampled = sda;
    if (spikes) begin
      // SDA spike while SCL is high, which must not look like a START or STOP
      #(bus.high / 8);
      spike_sda = 1'b1;
      #40;
      spike_sda = 1'b0;
      #(bus.high / 2 - bus.high / 8 - 40);
    end else begin
      #(bus.high / 2);
    end
    // A slow SCL fall reaches the target after the master has already changed SDA.
    if (fall_skew > 0) begin
      fork
        begin
          #(fall_skew);
          master_scl_low = 1'b1;
        end
      join_none
    end else begin
      master_scl_low = 1'b1;
    end
  endtask

  initial begin
    forever begin
      wait (engine_start);
      engine_start = 0;
      foreach (engine_ops[k]) begin
        bus_op_t operation;
        bit sampled;
        int value;
        operation = engine_ops[k];
        case (operation.kind)
          OP_START: begin
            master_sda_low = 1'b1;
            #(bus.start_hold);
            master_scl_low = 1'b1;
          end
          OP_RESTART: begin
            #(bus.low / 2);
            master_sda_low = 1'b0;
            #(bus.low / 2);
            master_scl_low = 1'b0;
            #(bus.start_setup);
            master_sda_low = 1'b1;
            #(bus.start_hold);
            master_scl_low = 1'b1;
          end
          OP_STOP: begin
            #(bus.low / 2);
            master_sda_low = 1'b1;
            #(bus.low / 2);
            master_scl_low = 1'b0;
            #(bus.stop_setup);
            master_sda_low = 1'b0;
            #(bus.free);
          end
          OP_SEND, OP_BITS: begin
            for (int b = 7; b > 7 - operation.bits; b--) begin
              clock_bit(1'b1, operation.value[b], sampled);
            end
            if (spikes) begin
              // SDA spike while SCL is low
              #(bus.low / 3);
              spike_sda = 1'b1;
              #40;
              spike_sda = 1'b0;
            end
            if (operation.kind == OP_SEND) begin
              clock_bit(1'b0, 1'b1, sampled);
              engine_results.push_back(int'(!sampled));
            end
          end
          OP_RECEIVE: begin
            value = 0;
            for (int b = 7; b >= 0; b--) begin
              clock_bit(1'b0, 1'b1, sampled);
              value[b] = sampled;
            end
            clock_bit(1'b1, operation.value == 0, sampled);
            engine_results.push_back(value);
          end
          OP_EXPECT_WRITE: expected_writes.push_back('{operation.address, operation.value});
          default: begin
            model_pointer = operation.value;
            expected_reads.delete();
          end
        endcase
      end
      engine_done = 1;
    end
  end

  int device;  // 7-bit device address

  // One write transfer: register address, then data words with auto-increment.
  task automatic write_registers(input int address, input int data[$], output bit all_acked);
    bus_op_t ops[$];
    int results[$];
    ops = '{
        op(OP_START),
        op(OP_SEND, device << 1),
        op(OP_SEND, address >> 8),
        op(OP_SEND, address & 'hFF),
        op(OP_POINTER, address)
    };
    foreach (data[k]) begin
      ops.push_back(op(OP_SEND, (data[k] >> 8) & 'hFF));
      ops.push_back(op(OP_EXPECT_WRITE, data[k] & 'hFFFF, 8, (address + k) & 'hFFFF));
      ops.push_back(op(OP_SEND, data[k] & 'hFF));
    end
    ops.push_back(op(OP_STOP));
    execute(ops, results);
    all_acked = 1;
    foreach (results[k]) all_acked &= results[k] == 1;
    if (!all_acked) expected_writes.delete();
  endtask

  task automatic write_register(input int address, input int data);
    bit acked;
    int words [$];
    words.push_back(data);
    write_registers(address, words, acked);
    check(acked, $sformatf("write %h acknowledged", address));
  endtask

  // Register address, repeated START, then words with auto-increment.
  task automatic read_registers(input int address, input int count, output int data[$],
                                output bit acked);
    bus_op_t ops[$];
    int results[$];
    ops = '{
        op(OP_START),
        op(OP_SEND, device << 1),
        op(OP_SEND, address >> 8),
        op(OP_SEND, address & 'hFF),
        op(OP_POINTER, address),
        op(OP_RESTART),
        op(OP_SEND, (device << 1) | 1)
    };
    for (int k = 0; k < count; k++) begin
      ops.push_back(op(OP_RECEIVE, 1));
      ops.push_back(op(OP_RECEIVE, int'(k != count - 1)));
    end
    ops.push_back(op(OP_STOP));
    execute(ops, results);
    acked = results.size() == 4 + 2 * count;
    for (int k = 0; k < 4 && k < results.size(); k++) acked &= results[k] == 1;
    data.delete();
    for (int k = 0; k < count && acked; k++) data.push_back((results[4+2*k] << 8) | results[5+2*k]);
  endtask

  // Reads and compares every word with the value the model had when the target captured it.
  task automatic read_and_check(input int address, input int count, input string what);
    int data  [$];
    bit acked;
    int bad;
    bad = 0;
    expected_reads.delete();
    read_registers(address, count, data, acked);
    check(acked, {what, ": acknowledged"});
    check(expected_reads.size() == count, $sformatf(
          "%s: %0d captures for %0d words", what, expected_reads.size(), count));
    foreach (data[k]) begin
      if (k < expected_reads.size() && data[k] != expected_reads[k]) begin
        bad++;
        if (bad < 5) begin
          $display("  %s: address %h read %h expected %h", what, (address + k) & 'hFFFF, data[k],
                   expected_reads[k]);
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d words differ", what, bad));
  endtask

  function automatic int read_one_expected(input int address);
    return model_read(address);
  endfunction

  task automatic settle();
    repeat (4) @(negedge clk);
    check(expected_writes.size() == 0 && unexpected_writes == 0, "every write arrived once");
    expected_writes.delete();
    unexpected_writes = 0;
  endtask

  // UPSETS
  task automatic upset_random_copy();
    int copy;
    int choice;
    int index;
    copy   = $urandom_range(TMR_COPIES - 1);
    choice = $urandom_range(7);
    index  = $urandom_range(63);
    case (choice)
      0: begin
        index = index % $bits(dut.u_settings.copy_r[0]);
        dut.u_settings.copy_r[copy][index] = !dut.u_settings.copy_r[copy][index];
      end
      1: begin
        index = index % 16;
        dut.g_column[3].u_pixel_mask.copy_r[copy][index] =
            !dut.g_column[3].u_pixel_mask.copy_r[copy][index];
      end
      2: begin
        index = index % 16;
        dut.g_column[12].u_inject_enable.copy_r[copy][index] =
            !dut.g_column[12].u_inject_enable.copy_r[copy][index];
      end
      3: begin
        index = index % $bits(dut.u_search_bound.copy_r[0]);
        dut.u_search_bound.copy_r[copy][index] = !dut.u_search_bound.copy_r[copy][index];
      end
      4: begin
        index = index % $bits(dut.u_target.u_state.copy_r[0]);
        dut.u_target.u_state.copy_r[copy][index] = !dut.u_target.u_state.copy_r[copy][index];
      end
      5: begin
        index = index % $bits(dut.u_target.u_scl_filter.u_state.copy_r[0]);
        dut.u_target.u_scl_filter.u_state.copy_r[copy][index] =
            !dut.u_target.u_scl_filter.u_state.copy_r[copy][index];
      end
      6: begin
        index = index % $bits(dut.u_target.u_sda_filter.u_state.copy_r[0]);
        dut.u_target.u_sda_filter.u_state.copy_r[copy][index] =
            !dut.u_target.u_sda_filter.u_state.copy_r[copy][index];
      end
      default: begin
        index = index % 16;
        dut.g_column[0].u_pixel_mask.copy_r[copy][index] =
            !dut.g_column[0].u_pixel_mask.copy_r[copy][index];
      end
    endcase
  endtask

  bit upsets_running = 0;
  int upsets_done = 0;

  initial begin
    forever begin
      @(negedge clk);
      upset_now = 0;
      if (upsets_running && $urandom_range(49) == 0) begin
        #1;
        upset_random_copy();
        upset_now = 1;
        upsets_done++;
        // one upset per register at a time, the vote repairs it at the next edge
        @(negedge clk);
        upset_now = 0;
      end
    end
  end

  // TESTS
  task automatic reset_chip(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    rst_tmr_n = '1;
  endtask

  task automatic test_header();
    int errors;
    $display("register header against the specification and the RTL package");
    errors = 0;
    check(fv_header("FV_ROC_I2C_ADDRESS_BASE") == 'h70, "device address base");
    check(fv_header_address("FV_ROC_I2C_ADDRESS", int'(PINS)) == ('h70 | int'(PINS)),
          "device address with pins");
    check(fv_header("FV_ROC_CHIP_ID") == A_CHIP_ID && fv_header("FV_ROC_CHIP_ID_VALUE"
          ) == CHIP_ID_VALUE, "chip id");
    foreach (field[k]) begin
      string name;
      int mask;
      name = field[k].name;
      mask = ((1 << field[k].width) - 1) << field[k].shift;
      if (k == F_BEFORE || k == F_AFTER) begin
        check(fv_header("FV_ROC_WINDOW") == field[k].address, {name, " address"});
        check(fv_header("FV_ROC_WINDOW_MAX") == field[k].high, {name, " max"});
        check(((fv_header("FV_ROC_WINDOW_RESET") & mask) >> field[k].shift) == field[k].reset, {
              name, " reset"});
      end else begin
        check(fv_header(name) == field[k].address, {name, " address"});
        check(fv_header({name, "_RESET"}) == field[k].reset, {name, " reset"});
        if (k == F_RATE) check(fv_header("FV_ROC_LINK_RATE_1280") == field[k].high, {name, " max"});
        else if (k == F_SOURCE) begin
          check(fv_header("FV_ROC_TRIGGER_SOURCE_CALIBRATION") == field[k].high, {name, " max"});
        end else check(fv_header({name, "_MAX"}) == field[k].high, {name, " max"});
        if (field[k].low != 0) check(fv_header({name, "_MIN"}) == field[k].low, {name, " min"});
      end
      check(fv_header({name, "_SHIFT"}) == field[k].shift, {name, " shift"});
      check(fv_header({name, "_MASK"}) == mask, {name, " mask"});
    end
    check(fv_header("FV_ROC_CLEAR") == A_CLEAR && fv_header("FV_ROC_CLEAR_COUNTERS"
          ) == 1 && fv_header("FV_ROC_CLEAR_LOST") == 2 && fv_header("FV_ROC_CLEAR_STICKY") == 4,
          "clear register");
    check(fv_header("FV_ROC_STATUS") == A_STATUS && fv_header("FV_ROC_STATUS_OFF_ORBIT"
          ) == 1 && fv_header("FV_ROC_STATUS_STROBE_ERROR") == 2 && fv_header(
          "FV_ROC_STATUS_COMMAND_ERROR") == 4 && fv_header("FV_ROC_STATUS_UNCORRECTABLE"
          ) == 8 && fv_header("FV_ROC_STATUS_TMR_MISMATCH") == 16 && fv_header("FV_ROC_STATUS_BUSY"
          ) == 'h100, "status register");
    check(fv_header("FV_ROC_SEARCH_LATE_BOUND") == A_SEARCH && fv_header(
          "FV_ROC_SEARCH_LATE_BOUND_RESET") == 8, "search late bound register");
    for (int c = 0; c < 16; c++) begin
      if (fv_header_address("FV_ROC_PIXEL_MASK", c) != A_MASK + c) errors++;
      if (fv_header_address("FV_ROC_INJECT_ENABLE", c) != A_INJECT + c) errors++;
    end
    for (int p = 0; p < PIXELS; p++) begin
      if (fv_header_address("FV_ROC_LOST_COUNT", p) != A_LOST + p) errors++;
      if (fv_header_address("FV_ROC_PIXEL", p) != p) errors++;
    end
    check(errors == 0, "mask, injection and lost-count addresses");
    check(fv_header("FV_ROC_COUNTERS") == COUNTERS, "number of counters");

    // every counter of the RTL package under its header name
    errors = 0;
    for (int k = 0; k < COUNTERS; k++) begin
      counter_e counter;
      string name;
      counter = counter_e'(k);
      name = {"FV_ROC_", counter.name()};
      if (fv_header(name) != k) begin
        errors++;
        $display("  %s is %0d in the header, %0d in the RTL", name, fv_header(name), k);
      end
      if (fv_header_address("FV_ROC_COUNTER", k) != A_COUNTER + k) errors++;
    end
    check(errors == 0, "counter numbers of the header and the RTL");
  endtask

  task automatic test_first_cycle_after_reset();
    int data  [$];
    bit acked;
    $display("access in the first cycle after reset, then reset values over the map");
    bus = FAST_PLUS;
    @(negedge clk);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (5) @(negedge clk);
    // START in the cycle in which reset ends
    rst_n = 1'b1;
    rst_tmr_n = '1;
    expected_reads.delete();
    read_registers(A_CHIP_ID, 1, data, acked);
    check(acked && data.size() == 1 && data[0] == CHIP_ID_VALUE, $sformatf(
          "chip id read from the first cycle after reset: %h", data.size() > 0 ? data[0] : -1));
    read_and_check('h0000, 'h30, "reset values");
    check(model_read(field[F_LATENCY].address) == 480, "model latency reset");
  endtask

  task automatic test_header_against_rtl();
    int data  [$];
    bit acked;
    int value;
    $display("register header against the RTL through I2C");
    foreach (field[k]) begin
      string name;
      int address, shift, mask;
      name = field[k].name;
      address = (k == F_BEFORE || k == F_AFTER) ? fv_header("FV_ROC_WINDOW") : fv_header(name);
      shift = fv_header({name, "_SHIFT"});
      mask = fv_header({name, "_MASK"});
      read_registers(address, 1, data, acked);
      value = (k == F_BEFORE || k == F_AFTER) ? (fv_header("FV_ROC_WINDOW_RESET") & mask) >> shift :
          fv_header({name, "_RESET"});
      check(acked && ((data[0] & mask) >> shift) == value, {name, " reset value from the RTL"});
    end
    foreach (field[k]) begin
      string name;
      int address, shift, mask, register_mask;
      name = field[k].name;
      address = (k == F_BEFORE || k == F_AFTER) ? fv_header("FV_ROC_WINDOW") : fv_header(name);
      shift = fv_header({name, "_SHIFT"});
      mask = fv_header({name, "_MASK"});
      // all ones clamp to the maximum, zero to the minimum
      write_register(address, 'hFFFF);
      read_registers(address, 1, data, acked);
      value = (k == F_RATE) ? fv_header("FV_ROC_LINK_RATE_1280") : (k == F_SOURCE) ?
          fv_header("FV_ROC_TRIGGER_SOURCE_CALIBRATION") : (k == F_BEFORE || k == F_AFTER) ?
          fv_header("FV_ROC_WINDOW_MAX") : fv_header({name, "_MAX"});
      check(((data[0] & mask) >> shift) == value, {name, " maximum from the RTL"});
      register_mask = (k == F_BEFORE || k == F_AFTER) ?
          fv_header("FV_ROC_WINDOW_BEFORE_MASK") | fv_header("FV_ROC_WINDOW_AFTER_MASK") : mask;
      check((data[0] & ~register_mask) == 0, {name, " bits outside the fields read 0"});
      if (field[k].low != 0) begin
        write_register(address, 0);
        read_registers(address, 1, data, acked);
        check(((data[0] & mask) >> shift) == fv_header({name, "_MIN"}), {
              name, " minimum from the RTL"});
      end
    end
    // counters, status bits and lost counts under their header addresses
    foreach (field[k]) write_register(field[k].address, field[k].reset << field[k].shift);
    write_register(fv_header("FV_ROC_WINDOW"), fv_header("FV_ROC_WINDOW_RESET"));
    begin
      string names[5] = '{
          "FV_ROC_COUNT_BC0_OFF_ORBIT",
          "FV_ROC_COUNT_STROBE_ERROR",
          "FV_ROC_COUNT_COMMAND_ERROR",
          "FV_ROC_COUNT_INDEX_UNCORRECTABLE",
          "FV_ROC_COUNT_TMR_RING"
      };
      string bits[5] = '{
          "FV_ROC_STATUS_OFF_ORBIT",
          "FV_ROC_STATUS_STROBE_ERROR",
          "FV_ROC_STATUS_COMMAND_ERROR",
          "FV_ROC_STATUS_UNCORRECTABLE",
          "FV_ROC_STATUS_TMR_MISMATCH"
      };
      for (int k = 0; k < 5; k++) begin
        write_register(fv_header("FV_ROC_CLEAR"), fv_header("FV_ROC_CLEAR_COUNTERS") | fv_header(
                       "FV_ROC_CLEAR_STICKY"));
        @(negedge clk);
        step_counter = fv_header(names[k]);
        step_size = 3;
        @(negedge clk);
        step_counter = -1;
        read_registers(fv_header_address("FV_ROC_COUNTER", fv_header(names[k])), 1, data, acked);
        check(data[0] == 3, {names[k], " counts in its header counter"});
        read_registers(fv_header("FV_ROC_STATUS"), 1, data, acked);
        check((data[0] & fv_header("FV_ROC_STATUS_MASK")) == fv_header(bits[k]), {bits[k], " set"});
      end
      write_register(fv_header("FV_ROC_CLEAR"), fv_header("FV_ROC_CLEAR_STICKY"));
      busy = 1'b1;
      read_registers(fv_header("FV_ROC_STATUS"), 1, data, acked);
      check(data[0] == fv_header("FV_ROC_STATUS_BUSY"), "busy bit live");
      busy = 1'b0;
    end
    for (int k = 0; k < 8; k++) begin
      int column, row, pixel;
      column = $urandom_range(15);
      row = $urandom_range(15);
      pixel = fv_header_address("FV_ROC_PIXEL", column * 16 + row);
      lost_count[column*16+row] = 8'($urandom_range(1, 255));
      read_registers(fv_header_address("FV_ROC_LOST_COUNT", pixel), 1, data, acked);
      check(data[0] == int'(lost_count[column*16+row]), "lost count of a pixel at its address");
    end
    // injection and mask of one pixel by header macros
    write_register(fv_header_address("FV_ROC_PIXEL_MASK", 5), 1 << 9);
    write_register(fv_header_address("FV_ROC_INJECT_ENABLE", 10), 1 << 2);
    @(negedge clk);
    check(cfg.pixel_mask == (PIXELS'(1) << fv_header_address("FV_ROC_PIXEL", 5 * 16 + 9)),
          "pixel mask bit of pixel (5, 9)");
    check(cfg.inject_enable == (PIXELS'(1) << fv_header_address("FV_ROC_PIXEL", 10 * 16 + 2)),
          "injection bit of pixel (10, 2)");
    // clear of the lost-hit counters
    begin
      int pulses;
      pulses = 0;
      fork
        write_register(fv_header("FV_ROC_CLEAR"), fv_header("FV_ROC_CLEAR_LOST"));
        repeat (30000) begin
          @(negedge clk);
          pulses += int'(lost_clear);
        end
      join
      check(pulses == 1, "one lost-clear pulse");
    end
    settle();
  endtask

  task automatic test_map_sweep();
    int data  [$];
    int words [$];
    bit acked;
    $display("write and read the whole map with auto-increment");
    for (int a = 0; a < 'h200; a++) words.push_back($urandom_range('hFFFF));
    write_registers(0, words, acked);
    check(acked, "map write acknowledged");
    settle();
    random_steps = 1;
    for (int k = 0; k < PIXELS; k++) lost_count[k] = 8'($urandom());
    read_and_check(0, 'h200, "map read");
    random_steps = 0;
    // past the map, and wrapping at the top of the address space
    words = '{'h1234, 'h5678, 'h9ABC, 'hDEF0};
    write_registers('hFFFE, words, acked);
    settle();
    read_and_check('hFFFC, 8, "address wrap");
    read_and_check('h01F0, 'h40, "beyond the map");
  endtask

  task automatic test_clamping();
    int values[$];
    $display("clamping of every field");
    foreach (field[k]) begin
      values = '{
          0,
          1,
          field[k].low - 1,
          field[k].low,
          field[k].low + 1,
          field[k].high - 1,
          field[k].high,
          field[k].high + 1,
          (1 << field[k].width) - 1,
          $urandom_range((1 << field[k].width) - 1)
      };
      foreach (values[v]) begin
        int data;
        if (values[v] < 0) continue;
        data = (values[v] << field[k].shift) |
            ($urandom_range('hFFFF) & ~(((1 << field[k].width) - 1) << field[k].shift));
        write_register(field[k].address, data);
        read_and_check(field[k].address, 1, $sformatf("%s written %0d", field[k].name, values[v]));
      end
    end
    settle();
  endtask

  task automatic test_bus_conditions();
    bus_op_t ops[$];
    int results[$];
    int cal_delay;
    $display("NACK of other addresses, incomplete pairs, bus reset in mid-byte");
    cal_delay = field[F_CAL_DELAY].address;
    // other device addresses, including every other strap setting
    for (int a = 0; a < 128; a++) begin
      if (a == device) continue;
      if (a % 9 != 0 && (a >> 3) != 'b1110) continue;
      ops = '{op(OP_START), op(OP_SEND, a << 1), op(OP_SEND, 'h00), op(OP_STOP)};
      execute(ops, results);
      check(results[0] == 0 && results[1] == 0, $sformatf("no acknowledge at address %h", a));
    end
    check(expected_writes.size() == 0, "nothing written for other addresses");

    // incomplete pairs are dropped at STOP and at a repeated START
    write_register(cal_delay, 100);
    ops = '{
        op(OP_START),
        op(OP_SEND, device << 1),
        op(OP_SEND, 0),
        op(OP_SEND, cal_delay),
        op(OP_SEND, 'h01),
        op(OP_STOP)
    };
    execute(ops, results);
    ops = '{
        op(OP_START),
        op(OP_SEND, device << 1),
        op(OP_SEND, 0),
        op(OP_SEND, cal_delay),
        op(OP_SEND, 'h01),
        op(OP_POINTER, cal_delay),
        op(OP_RESTART),
        op(OP_SEND, (device << 1) | 1),
        op(OP_RECEIVE, 1),
        op(OP_RECEIVE, 0),
        op(OP_STOP)
    };
    execute(ops, results);
    check(results[4] == 1, "read after a repeated START acknowledged");
    check(((results[5] << 8) | results[6]) == 100, "incomplete pairs left the register alone");

    // STOP or START in mid-byte of the data, then of the device address
    for (int bits = 1; bits < 8; bits++) begin
      ops = '{
          op(OP_START),
          op(OP_SEND, device << 1),
          op(OP_SEND, 0),
          op(OP_SEND, cal_delay),
          op(OP_SEND, 'h01),
          op(OP_BITS, 'h00, bits)
      };
      if (bits % 2 == 0) begin
        ops.push_back(op(OP_STOP));
      end else begin
        ops.push_back(op(OP_RESTART));
        ops.push_back(op(OP_BITS, device << 1, bits));
        ops.push_back(op(OP_STOP));
      end
      execute(ops, results);
      read_and_check(cal_delay, 1, $sformatf("after a bus reset at bit %0d", bits));
    end
    settle();
    // the target answers the next transfer normally
    write_register(cal_delay, 200);
    read_and_check(cal_delay, 2, "write after bus resets");
    // a read without a register address goes on at the pointer
    expected_reads.delete();
    ops = '{
        op(OP_START),
        op(OP_SEND, (device << 1) | 1),
        op(OP_RECEIVE, 1),
        op(OP_RECEIVE, 0),
        op(OP_STOP)
    };
    execute(ops, results);
    check(results[0] == 1, "current-address read acknowledged");
    check(expected_reads.size() == 1 && ((results[1] << 8) | results[2]) == expected_reads[0],
          "current-address read");
    settle();
  endtask

  task automatic test_reset_during_transfer();
    bit acked;
    int words [$];
    int data  [$];
    $display("reset in mid-transfer and no acknowledge while in reset");
    write_register(field[F_ORBIT].address, 100);
    // reset in the middle of a long write
    for (int k = 0; k < 8; k++) words.push_back('h0100 + k);
    fork
      write_registers(field[F_LATENCY].address, words, acked);
      begin
        #(30 * 1000);
        reset_chip(10);
      end
    join
    expected_writes.delete();
    unexpected_writes = 0;
    check(!acked, "bytes after the reset are not acknowledged");
    check(cfg.orbit_length == 12'd3564 && int'(cfg.latency) == model_field[F_LATENCY],
          "registers at reset values");
    // no acknowledge while in reset
    @(negedge clk);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    read_registers(A_CHIP_ID, 1, data, acked);
    check(!acked, "no acknowledge in reset");
    write_registers(field[F_ORBIT].address, '{50}, acked);
    check(!acked, "no write acknowledge in reset");
    expected_writes.delete();
    @(negedge clk);
    rst_n = 1'b1;
    rst_tmr_n = '1;
    settle();
    read_and_check(0, 16, "after reset");
  endtask

  task automatic test_counter_snapshot();
    $display("counter snapshot consistency and saturation");
    write_register(A_CLEAR, 1);
    // a counter that steps every cycle carries into the high byte between the two bytes
    step_counter = int'(COUNT_LATE_HITS);
    step_size = 1;
    for (int k = 0; k < 6; k++)
      read_and_check(A_COUNTER + int'(COUNT_LATE_HITS), 3, "rising counter");
    step_size = 15;
    repeat (5000) @(negedge clk);
    read_and_check(A_COUNTER + int'(COUNT_LATE_HITS), 1, "saturated counter");
    check(model_counter[COUNT_LATE_HITS] == 'hFFFF, "model saturated");
    step_counter = -1;
    random_steps = 1;
    read_and_check(A_COUNTER, COUNTERS, "all counters under random steps");
    read_and_check(A_STATUS, 1, "status under random steps");
    random_steps = 0;
    write_register(A_CLEAR, 7);
    read_and_check(A_COUNTER, COUNTERS, "counters after clear");
    read_and_check(A_STATUS, 1, "status after clear");
    settle();
  endtask

  task automatic test_step_sums();
    int cycles = 7;
    int expected[COUNTERS];
    int data[$];
    bit acked;
    int bad;
    $display("steps of several units in one cycle");
    write_register(A_CLEAR, 1);
    @(negedge clk);

    // column at its largest step and every quadrant on the same counters
    foreach (source_steps[source]) source_steps[source] = '0;
    source_steps[1][COUNT_LATE_HITS] = '1;
    source_steps[1][COUNT_TMR_COLLECTOR] = 1;
    for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
      source_steps[4+quadrant][COUNT_LATE_HITS] = 1;
      source_steps[4+quadrant][COUNT_TMR_COLLECTOR] = 1;
      source_steps[4+QUADRANTS+quadrant][COUNT_DROPPED_HITS] = 1;
    end
    foreach (source_steps[source]) source_steps[source][COUNT_FRAMES] = '1;

    foreach (expected[k]) begin
      expected[k] = 0;
      foreach (source_steps[source]) expected[k] += cycles * int'(source_steps[source][k]);
    end

    sum_sources = 1;
    repeat (cycles) @(negedge clk);
    sum_sources = 0;

    read_registers(A_COUNTER, COUNTERS, data, acked);
    check(acked && data.size() == COUNTERS, "counters read after summed steps");
    bad = 0;
    foreach (data[k]) begin
      if (data[k] != expected[k]) begin
        bad++;
        $display("  counter %0d read %0d expected %0d", k, data[k], expected[k]);
      end
    end
    check(bad == 0, "every step of every unit counted");
    write_register(A_CLEAR, 7);
    settle();
  endtask

  // A crossing lasts 40 cycles here, so a hold of 1,024 crossings spans several transfers.
  task automatic test_search_bound();
    realtime lowered;
    $display("search late bound: raise at once, hold 1,024 crossings after a lowering");
    phase_period = 40;
    write_register(field[F_LATE_BOUND].address, 8);
    repeat (40 * 1030) @(negedge clk);
    check(cfg.search_late_bound == 4'd8, "idle search bound follows");
    write_register(field[F_LATE_BOUND].address, 12);
    check(cfg.search_late_bound == 4'd12, "raised bound at once");
    write_register(field[F_LATE_BOUND].address, 3);
    check(cfg.search_late_bound == 4'd12 && cfg.late_bound == 4'd3, "lowered bound held");
    // a second lowering restarts the hold, a raise below the held value changes nothing
    write_register(field[F_LATE_BOUND].address, 2);
    lowered = $realtime;
    write_register(field[F_LATE_BOUND].address, 6);
    check(cfg.search_late_bound == 4'd12, "raise below the held bound");
    #(lowered + 1024 * 40 * CLOCK_PERIOD - 10000 - $realtime);
    check(cfg.search_late_bound == 4'd12, "hold restarted by the second lowering");
    #20000;
    check(cfg.search_late_bound == 4'd6, "bound follows the current value after the hold");
    // a raise above the held value during a hold
    write_register(field[F_LATE_BOUND].address, 1);
    write_register(field[F_LATE_BOUND].address, 15);
    check(cfg.search_late_bound == 4'd15, "raise above the held value");
    write_register(field[F_LATE_BOUND].address, 0);
    check(cfg.search_late_bound == 4'd15, "lowered to 0, held");
    repeat (40 * 1030) @(negedge clk);
    check(cfg.search_late_bound == 4'd0, "bound reaches 0 after the hold");
    read_and_check(A_SEARCH, 1, "search bound register");
    phase_period = 2;
    settle();
  endtask

  task automatic test_upsets();
    bit acked;
    int words[$];
    int count_before;
    $display("upsets in every copy under traffic, no glitch on the configuration");
    write_register(A_CLEAR, 7);
    settle();
    upsets_running = 1;
    for (int round = 0; round < 6; round++) begin
      words.delete();
      // every register from LATENCY on, CLEAR written with 0 to keep the counts
      for (int a = 'h01; a < 'h30; a++) words.push_back(a == A_CLEAR ? 0 : $urandom_range('hFFFF));
      write_registers('h0001, words, acked);
      check(acked, "writes acknowledged during upsets");
      settle();
      read_and_check(0, 'h30, "reads during upsets");
      write_register(field[F_LATE_BOUND].address, $urandom_range(15));
    end
    upsets_running = 0;
    settle();
    check(upsets_done > 100, $sformatf("%0d upsets injected", upsets_done));
    read_and_check(A_COUNTER + int'(COUNT_TMR_CONFIG), 1, "mismatch counter of the unit");
    check(model_counter[COUNT_TMR_CONFIG] == upsets_done, $sformatf(
          "every upset counted once: %0d of %0d", model_counter[COUNT_TMR_CONFIG], upsets_done));
    read_and_check(A_STATUS, 1, "mismatch status bit");

    // one reset chain held for five cycles: the vote keeps the configuration, and the copy
    // differs from the others in each of those cycles
    for (int copy = 0; copy < TMR_COPIES; copy++) begin
      @(posedge clk);
      #2;
      rst_tmr_n[copy] = 1'b0;
      repeat (5) begin
        @(posedge clk);
        #2;
        chain_held = 1;
      end
      rst_tmr_n[copy] = 1'b1;
      @(posedge clk);
      #2;
      chain_held = 0;
      settle();
    end
    read_and_check(A_COUNTER + int'(COUNT_TMR_CONFIG), 1,
                   "mismatch counter after held reset chains");
  endtask

  task automatic test_bus_speeds();
    int words[$];
    bit acked;
    bus_timing_t speeds[3] = '{STANDARD, FAST, FAST_PLUS};
    $display("standard, fast and fast-mode plus timing, with and without spikes");
    foreach (speeds[s]) begin
      bus = speeds[s];
      for (int with_spikes = 0; with_spikes < 2; with_spikes++) begin
        spikes = with_spikes[0];
        random_hold = 1;
        words = '{$urandom_range('hFFFF), $urandom_range('hFFFF), $urandom_range('hFFFF)};
        write_registers(A_MASK + 3, words, acked);
        check(acked, {bus.name, " write acknowledged"});
        settle();
        read_and_check(A_MASK + 2, 5, {bus.name, " read"});
        random_hold = 0;
        write_registers(A_INJECT + 7, words, acked);
        check(acked, {bus.name, " write with zero hold acknowledged"});
        settle();
        read_and_check(A_INJECT + 6, 5, {bus.name, " read with zero hold"});
      end
    end
    // zero hold with the slowest fast-mode plus SCL fall
    spikes = 0;
    random_hold = 0;
    fall_skew = 120;
    words = '{$urandom_range('hFFFF), $urandom_range('hFFFF), $urandom_range('hFFFF)};
    write_registers(A_MASK + 9, words, acked);
    check(acked, "write with a slow SCL fall acknowledged");
    settle();
    read_and_check(A_MASK + 8, 5, "read with a slow SCL fall");
    fall_skew = 0;
    random_hold = 1;
    bus = FAST_PLUS;
  endtask

  // RESET WITH THE BUS IN USE
  // At the top level the internal reset ends two edges after the edge that first samples i_rst_n
  // high, and the bus levels sampled at that edge are the starting levels. Here i_rst_n is the
  // internal reset, so the levels of the second edge before the first edge out of reset are taken.
  // SDA is pulled low under a high SCL before the sda_low_edges-th edge before that first edge.
  task automatic reset_on_bus(input int sda_low_edges);
    @(negedge clk);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    for (int k = 8; k > 0; k--) begin
      if (k == sda_low_edges) master_sda_low = 1'b1;
      @(negedge clk);
    end
    rst_n = 1'b1;
    rst_tmr_n = '1;
  endtask

  // Bytes of a CAL_DELAY write, starting with SCL low after a reset.
  function automatic void write_bytes(input int data, input bit expect_write, ref bus_op_t ops[$]);
    int cal_delay;
    cal_delay = field[F_CAL_DELAY].address;
    ops.push_back(op(OP_SEND, device << 1));
    ops.push_back(op(OP_SEND, cal_delay >> 8));
    ops.push_back(op(OP_SEND, cal_delay & 'hFF));
    ops.push_back(op(OP_SEND, data >> 8));
    if (expect_write) ops.push_back(op(OP_EXPECT_WRITE, data, 8, cal_delay));
    ops.push_back(op(OP_SEND, data & 'hFF));
  endfunction

  function automatic int acknowledged(input int results[$]);
    int count;
    count = 0;
    foreach (results[k]) count += results[k];
    return count;
  endfunction

  task automatic test_reset_on_busy_bus();
    bus_op_t ops[$];
    int results[$];
    int cal_delay;
    $display("reset released with SDA low under a high SCL");
    cal_delay = field[F_CAL_DELAY].address;
    bus = FAST_PLUS;

    // SDA held low through the end of reset, bytes without a START, then a repeated START
    reset_on_bus(6);
    #2000;
    master_scl_low = 1'b1;
    ops.delete();
    write_bytes('h0123, 1'b0, ops);
    execute(ops, results);
    check(acknowledged(results) == 0, $sformatf(
          "no acknowledge without a START after reset: %0d of 5 bytes", acknowledged(results)));
    check(dut.u_target.state_r.state == fv_config_pkg::I2C_IDLE,
          "target idle after bytes without a START");
    settle();
    ops = '{op(OP_RESTART)};
    write_bytes('h0123, 1'b1, ops);
    ops.push_back(op(OP_STOP));
    execute(ops, results);
    check(acknowledged(results) == 5, $sformatf(
          "write after a START acknowledged: %0d of 5 bytes", acknowledged(results)));
    settle();
    read_and_check(cal_delay, 1, "written after a START");

    // SDA low at the edge whose levels are taken, then a STOP and a full transfer
    reset_on_bus(2);
    #(bus.start_hold);
    master_scl_low = 1'b1;
    ops.delete();
    write_bytes('h0045, 1'b0, ops);
    ops.push_back(op(OP_STOP));
    execute(ops, results);
    check(acknowledged(results) == 0, $sformatf(
          "no acknowledge for SDA low at the sampled edge: %0d of 5 bytes", acknowledged(results)));
    settle();
    read_and_check(cal_delay, 1, "no write without a START");
    write_register(cal_delay, 'h0067);
    read_and_check(cal_delay, 1, "written after a STOP");

    // SDA falling one edge later is a START
    reset_on_bus(1);
    #(bus.start_hold);
    master_scl_low = 1'b1;
    ops.delete();
    write_bytes('h0089, 1'b1, ops);
    ops.push_back(op(OP_STOP));
    execute(ops, results);
    check(acknowledged(results) == 5, $sformatf(
          "START after the sampled edge acknowledged: %0d of 5 bytes", acknowledged(results)));
    settle();
    read_and_check(cal_delay, 1, "written after a START in reset");

    // bus free at the end of reset
    reset_on_bus(0);
    #(bus.free);
    write_register(cal_delay, 'h00AB);
    read_and_check(cal_delay, 1, "written after reset with the bus free");
  endtask

  initial begin
    void'($urandom(SEED));
    fill_map();
    device = fv_header_address("FV_ROC_I2C_ADDRESS", int'(PINS));
    pins = PINS;
    busy = 1'b0;
    lost_count = '0;
    timebase = '0;
    count_steps = '0;
    rst_n = 1'b0;
    rst_tmr_n = '0;
    bus = FAST_PLUS;
    repeat (4) @(negedge clk);
    checking = 1;

    test_header();
    test_first_cycle_after_reset();
    test_header_against_rtl();
    test_map_sweep();
    test_clamping();
    test_bus_conditions();
    test_reset_during_transfer();
    test_counter_snapshot();
    test_step_sums();
    test_search_bound();
    test_upsets();
    test_bus_speeds();
    test_reset_on_busy_bus();

    check(sda_violations == 0, "target never changed SDA while SCL was high");
    $display("%0d register writes, %0d register captures", writes_seen, captures);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
