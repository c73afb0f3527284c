`timescale 1ns / 1ps
// Reset of the cluster engine from an unknown start, for the RTL and the synthesized netlist alike.
module tb_gate_reset_cluster;

  // PORT WIDTHS
  localparam int LINK_W = 16;
  localparam int ADDRESS_W = 3;

  // RUN
  localparam realtime HALF_PERIOD = 6.25ns;
  localparam int RESET_CYCLES = 32;  // edges that sample i_rst_n low
  localparam int RUN_CYCLES = 2000;  // cycles after the internal reset, past the table clear
  localparam int REPORT_LIMIT = 20;
  localparam logic [ADDRESS_W-1:0] I2C_ADDRESS = 3'b011;
  localparam int QUARTER = 20;  // cycles per quarter of the SCL period, 1 MHz

  // SPECIFIED VALUES
  localparam int SYNC_STAGES = 2;
  localparam logic [LINK_W-1:0] IDLE_WORD = 16'h4B78;
  localparam logic [7:0] DEVICE_WRITE = {4'b1101, I2C_ADDRESS, 1'b0};
  localparam logic [7:0] DEVICE_READ = {4'b1101, I2C_ADDRESS, 1'b1};

  // Registers read back after reset, with their reset values. CLEAR is write only and reads 0.
  localparam int CONFIG_REGISTERS = 13;
  localparam int COUNTER_BASE = 'h40;
  localparam int COUNTERS = 16;
  localparam int REGISTERS = CONFIG_REGISTERS + COUNTERS;
  localparam logic [15:0] CONFIG_RESET[CONFIG_REGISTERS] = '{
      16'hC1E0,
      16'h0002,
      16'd250,
      16'd16,
      16'd1023,
      16'd6250,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0
  };

  // Cycle n is the time after the n-th rising edge of the clock. The internal reset is asserted
  // at the edges RESET_START to RESET_END.
  localparam int RESET_START = 1 + SYNC_STAGES;
  localparam int RESET_END = RESET_CYCLES + SYNC_STAGES;
  localparam int LAST_CYCLE = RESET_END + RUN_CYCLES;

  // OBSERVED OUTPUTS
  localparam int OUTPUTS = 3;
  localparam int VALID = 0;
  localparam int SDA_OE = 1;
  localparam int WORD = 2;
  localparam int CONTROL_OUTPUTS = 2;  // all but the word
  localparam string OUTPUT_NAME[OUTPUTS] = '{"o_valid", "o_sda_oe", "o_word"};

  // DUT
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [   LINK_W-1:0] link_word = IDLE_WORD;
  logic                 link_valid = 1'b1;
  logic                 ready = 1'b1;
  logic [ADDRESS_W-1:0] i2c_address = I2C_ADDRESS;
  logic                 scl = 1'b1;
  logic                 master_sda = 1'b1;
  logic                 sda;
  logic [   LINK_W-1:0] word;
  logic                 valid;
  logic                 sda_oe;

  fv_cluster_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_link_word  (link_word),
      .i_link_valid (link_valid),
      .o_word       (word),
      .o_valid      (valid),
      .i_ready      (ready),
      .i_i2c_address(i2c_address),
      .i_scl        (scl),
      .i_sda        (sda),
      .o_sda_oe     (sda_oe)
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
      VALID:   return $isunknown(valid);
      SDA_OE:  return $isunknown(sda_oe);
      default: return $isunknown(word);
    endcase
  endfunction

  // SAMPLING AND STIMULUS
  // Outputs are sampled and inputs changed at the falling edge, half a cycle from the edges that
  // the engine samples. The link sends idle words throughout, which the engine ignores in reset.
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
      check(!$isunknown(valid), "o_valid unknown");
      check(!$isunknown(sda_oe), "o_sda_oe unknown");
      check(!$isunknown(word), $sformatf("o_word unknown (%b)", word));
    end

    if (cycle >= RESET_START && cycle <= RESET_END) begin
      check(valid === 1'b0, $sformatf("o_valid %b in reset", valid));
      check(sda_oe === 1'b0, $sformatf("o_sda_oe %b in reset", sda_oe));
      check(word === '0, $sformatf("o_word %h in reset", word));
    end

    if (cycle > RESET_END) begin
      check(valid === 1'b0, $sformatf("o_valid %b with no frame received", valid));
      if (!i2c_active)
        check(sda_oe === 1'b0, $sformatf("o_sda_oe %b with the I2C bus idle", sda_oe));
    end

    rst_n <= cycle >= RESET_CYCLES;
  end

  // I2C MASTER
  `include "fv_gate_i2c_master.svh"

  function automatic void check_register(input int address, input logic [15:0] value,
                                         input logic [15:0] expected);
    registers_read++;
    if (value !== expected) begin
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
      check_register(index, values[index], CONFIG_RESET[index]);
    end
    read_block(COUNTER_BASE, COUNTERS, values);
    foreach (values[index]) begin
      check_register(COUNTER_BASE + index, values[index], '0);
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

    for (int index = 0; index < OUTPUTS; index++) begin
      $display("%s known from cycle %0d, unknown in %0d cycles", OUTPUT_NAME[index],
               last_unknown[index] + 1, unknown_cycles[index]);
    end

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
      $display("PASS reset from X: control outputs known from cycle %0d, word from cycle %0d",
               max_known(CONTROL_OUTPUTS), last_unknown[WORD] + 1);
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
