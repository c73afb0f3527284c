`timescale 1ns / 1ps
// Reset of the whole chip from an unknown start, for the RTL and the synthesized netlist alike.
module tb_gate_reset;

  // PORT WIDTHS
  localparam int PIXELS = 256;
  localparam int TOA_W = 10;
  localparam int TOT_W = 9;
  localparam int CAL_W = 10;
  localparam int COMMAND_W = 8;
  localparam int ADDRESS_W = 3;
  localparam int LINK_W = 16;

  // RUN
  localparam realtime HALF_PERIOD = 6.25ns;
  localparam int RESET_CYCLES = 32;  // edges that sample i_rst_n low
  localparam int RUN_CYCLES = 4000;  // cycles after the internal reset
  localparam int REPORT_LIMIT = 20;
  localparam logic [ADDRESS_W-1:0] I2C_ADDRESS = 3'b101;
  localparam int QUARTER = 20;  // cycles per quarter of the SCL period, 1 MHz

  // SPECIFIED VALUES
  localparam int SYNC_STAGES = 2;
  localparam logic [COMMAND_W-1:0] IDLE_COMMAND = 8'hA9;
  localparam logic [LINK_W-1:0] IDLE_WORD = 16'h4B78;
  localparam logic [LINK_W-1:0] SYNC_WORD = 16'h5AC3;
  localparam int SYNC_BURST = 16;
  localparam int IDLE_RUN_MAX = 255;
  localparam logic [7:0] DEVICE_WRITE = {4'b1110, I2C_ADDRESS, 1'b0};
  localparam logic [7:0] DEVICE_READ = {4'b1110, I2C_ADDRESS, 1'b1};

  // Registers read back after reset, with their reset values. CLEAR is write only and is checked
  // for known bits alone.
  localparam int CONFIG_REGISTERS = 13;
  localparam int CLEAR_ADDRESS = 16'h000A;
  localparam int COUNTER_BASE = 16'h0040;
  localparam int COUNTERS = 30;
  localparam int REGISTERS = CONFIG_REGISTERS + COUNTERS;
  localparam logic [15:0] CONFIG_RESET[CONFIG_REGISTERS] = '{
      16'hF5C0,
      16'd480,
      16'h0011,
      16'd8,
      16'd2,
      16'd0,
      16'd16,
      16'd481,
      16'd3564,
      16'd128,
      16'd0,
      16'd0,
      16'd8
  };

  // Cycle n is the time after the n-th rising edge of the clock. The internal reset is asserted
  // at the edges RESET_START to RESET_END.
  localparam int RESET_START = 1 + SYNC_STAGES;
  localparam int RESET_END = RESET_CYCLES + SYNC_STAGES;
  localparam int LAST_CYCLE = RESET_END + RUN_CYCLES;

  // OBSERVED OUTPUTS
  localparam int OUTPUTS = 5;
  localparam int LINK_VALID = 0;
  localparam int BUSY = 1;
  localparam int SDA_OE = 2;
  localparam int INJECT = 3;
  localparam int LINK_WORD = 4;
  localparam int CONTROL_OUTPUTS = 4;  // all but the link word
  localparam string OUTPUT_NAME[OUTPUTS] = '{
      "o_link_valid",
      "o_busy",
      "o_sda_oe",
      "o_inject",
      "o_link_word"
  };

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    bc_strobe = 1'b0;
  logic [      PIXELS-1:0] fe_hit = '0;
  logic [PIXELS*TOA_W-1:0] fe_toa = '0;
  logic [PIXELS*TOT_W-1:0] fe_tot = '0;
  logic [PIXELS*CAL_W-1:0] fe_cal = '0;
  logic [   COMMAND_W-1:0] command = IDLE_COMMAND;
  logic [   ADDRESS_W-1:0] i2c_address = I2C_ADDRESS;
  logic                    scl = 1'b1;
  logic                    master_sda = 1'b1;
  logic                    sda;
  logic [      PIXELS-1:0] inject;
  logic                    sda_oe;
  logic [      LINK_W-1:0] link_word;
  logic                    link_valid;
  logic                    busy;

  fv_roc_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bc_strobe  (bc_strobe),
      .i_fe_hit     (fe_hit),
      .i_fe_toa     (fe_toa),
      .i_fe_tot     (fe_tot),
      .i_fe_cal     (fe_cal),
      .o_inject     (inject),
      .i_command    (command),
      .i_i2c_address(i2c_address),
      .i_scl        (scl),
      .i_sda        (sda),
      .o_sda_oe     (sda_oe),
      .o_link_word  (link_word),
      .o_link_valid (link_valid),
      .o_busy       (busy)
  );

  always #HALF_PERIOD clk = ~clk;

  // The bus reads an unknown enable as released, so that the input stays known. The enable itself
  // is checked in every cycle.
  assign sda = master_sda && sda_oe !== 1'b1;

  // RESULTS
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int unknown_cycles[OUTPUTS];
  int last_unknown[OUTPUTS];
  int first_valid = -1;
  int valid_slots = 0;
  int sync_words = 0;
  int idle_run = 0;
  logic [LINK_W-1:0] previous_word;
  bit i2c_active = 1'b0;
  int registers_read = 0;
  int registers_wrong = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit output_unknown(input int index);
    case (index)
      LINK_VALID: return $isunknown(link_valid);
      BUSY: return $isunknown(busy);
      SDA_OE: return $isunknown(sda_oe);
      INJECT: return $isunknown(inject);
      default: return $isunknown(link_word);
    endcase
  endfunction

  // LINK AFTER RESET
  // The link sends the burst of sync words first, then idle words with a sync word in every
  // 256th idle slot. LINK_RATE resets to 1,280 Mb/s, so once started it has a slot every cycle.
  function automatic void check_link();
    if (first_valid < 0 && link_valid !== 1'b1) begin
      check(link_word === previous_word, $sformatf(
            "link word %h changed outside a word slot before the sync burst", link_word));
      return;
    end
    if (first_valid < 0) first_valid = cycle;
    check(link_valid === 1'b1, $sformatf("no word slot in cycle %0d at 1,280 Mb/s", cycle));
    if (link_valid !== 1'b1) return;
    valid_slots++;
    if (valid_slots <= SYNC_BURST) begin
      check(link_word === SYNC_WORD, $sformatf(
            "word %0d of the sync burst is %h", valid_slots, link_word));
      idle_run = 0;
    end else if (idle_run == IDLE_RUN_MAX) begin
      check(link_word === SYNC_WORD, $sformatf(
            "word %h after %0d idle words, expected sync", link_word, idle_run));
      idle_run = 0;
    end else begin
      check(link_word === IDLE_WORD, $sformatf(
            "word %h after %0d idle words, expected idle", link_word, idle_run));
      idle_run++;
    end
    if (link_word === SYNC_WORD) sync_words++;
  endfunction

  // SAMPLING AND STIMULUS
  // Outputs are sampled and inputs changed at the falling edge, half a cycle from the edges that
  // the chip samples.
  always @(posedge clk) cycle <= cycle + 1;

  // The disable terms of the design's assertions are unknown until the internal reset starts.
  initial begin
    $assertoff(0, dut);
    wait (cycle == RESET_START);
    @(negedge clk);
    $asserton(0, dut);
  end

  always @(negedge clk) begin
    for (int index = 0; index < OUTPUTS; index++) begin
      if (output_unknown(index)) begin
        unknown_cycles[index]++;
        last_unknown[index] = cycle;
      end
    end

    if (cycle >= RESET_START) begin
      check(!$isunknown(link_valid), "o_link_valid unknown");
      check(!$isunknown(busy), "o_busy unknown");
      check(!$isunknown(sda_oe), "o_sda_oe unknown");
      check(!$isunknown(inject), $sformatf("o_inject unknown (%b)", inject));
    end

    if (cycle >= RESET_START && cycle <= RESET_END) begin
      check(link_valid === 1'b0, $sformatf("o_link_valid %b in reset", link_valid));
      check(busy === 1'b0, $sformatf("o_busy %b in reset", busy));
      check(sda_oe === 1'b0, $sformatf("o_sda_oe %b in reset", sda_oe));
      check(inject === '0, $sformatf("o_inject %h in reset", inject));
      check(link_word === IDLE_WORD, $sformatf("o_link_word %h in reset", link_word));
    end

    if (cycle > RESET_END) begin
      check(busy === 1'b0, $sformatf("o_busy %b with no trigger pending", busy));
      if (!i2c_active)
        check(sda_oe === 1'b0, $sformatf("o_sda_oe %b with the I2C bus idle", sda_oe));
      check(inject === '0, $sformatf("o_inject %h with no CAL command", inject));
      check_link();
    end
    previous_word = link_word;

    rst_n <= cycle >= RESET_CYCLES;
    bc_strobe <= ~bc_strobe;
  end

  // I2C MASTER
  `include "fv_gate_i2c_master.svh"

  function automatic void check_register(input int address, input logic [15:0] value,
                                         input logic [15:0] expected, input bit known_only);
    registers_read++;
    if ($isunknown(value) || (!known_only && value !== expected)) begin
      registers_wrong++;
      failed++;
      $error("register %h reads %h, expected %h", address[15:0], value, expected);
    end else begin
      passed++;
    end
  endfunction

  task automatic read_registers();
    logic [15:0] values[$];
    i2c_active = 1'b1;
    read_block(0, CONFIG_REGISTERS, values);
    foreach (values[index]) begin
      check_register(index, values[index], CONFIG_RESET[index], index == CLEAR_ADDRESS);
    end
    read_block(COUNTER_BASE, COUNTERS, values);
    foreach (values[index]) begin
      check_register(COUNTER_BASE + index, values[index], '0, 1'b0);
    end
    wait_quarter();
    i2c_active = 1'b0;
  endtask

  // SUMMARY
  initial begin
    for (int index = 0; index < OUTPUTS; index++) begin
      unknown_cycles[index] = 0;
      last_unknown[index]   = -1;
    end

    wait (cycle == LAST_CYCLE + 1);

    check(first_valid >= 0, "o_link_valid never rose after reset");
    check(valid_slots > SYNC_BURST + IDLE_RUN_MAX + 1, $sformatf(
          "%0d word slots, too few to see a sync word after the burst", valid_slots));

    for (int index = 0; index < OUTPUTS; index++) begin
      $display("%s known from cycle %0d, unknown in %0d cycles", OUTPUT_NAME[index],
               last_unknown[index] + 1, unknown_cycles[index]);
    end
    $display("link: first word slot in cycle %0d, %0d slots, %0d sync words", first_valid,
             valid_slots, sync_words);

    if ($test$plusargs("read_registers")) begin
      int unknown_before;
      @(negedge clk);
      unknown_before = unknown_cycles[SDA_OE];
      read_registers();
      check(registers_read == REGISTERS, $sformatf("%0d registers read", registers_read));
      $display(
          "registers after reset: %0d read, %0d wrong or unknown, o_sda_oe unknown in %0d cycles",
          registers_read, registers_wrong, unknown_cycles[SDA_OE] - unknown_before);
    end

    if (failed == 0) begin
      $display("PASS reset from X: control outputs known from cycle %0d, link word from cycle %0d",
               max_known(CONTROL_OUTPUTS), last_unknown[LINK_WORD] + 1);
    end else begin
      $error("FAIL reset from X: %0d checks failed", failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  function automatic int max_known(input int outputs);
    int latest = 0;
    for (int index = 0; index < outputs; index++) begin
      if (last_unknown[index] + 1 > latest) latest = last_unknown[index] + 1;
    end
    return latest;
  endfunction

endmodule
