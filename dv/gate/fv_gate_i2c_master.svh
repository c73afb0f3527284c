// I2C master tasks of the gate-level reset testbenches, included inside the testbench module.
// The includer declares clk, scl, master_sda, sda_oe, QUARTER, DEVICE_WRITE, DEVICE_READ and check().

  // Bits change in the middle of SCL low and are sampled in the middle of SCL high.
  task automatic wait_quarter();
    repeat (QUARTER) @(negedge clk);
  endtask

  task automatic i2c_start();
    master_sda = 1'b1;
    wait_quarter();
    scl = 1'b1;
    wait_quarter();
    master_sda = 1'b0;
    wait_quarter();
    scl = 1'b0;
    wait_quarter();
  endtask

  task automatic i2c_stop();
    master_sda = 1'b0;
    wait_quarter();
    scl = 1'b1;
    wait_quarter();
    master_sda = 1'b1;
    wait_quarter();
  endtask

  task automatic i2c_bit(input logic value, output logic seen);
    master_sda = value;
    wait_quarter();
    scl = 1'b1;
    wait_quarter();
    seen = master_sda & ~sda_oe;
    wait_quarter();
    scl = 1'b0;
    wait_quarter();
  endtask

  task automatic i2c_write_byte(input logic [7:0] value, input string what);
    logic seen;
    for (int position = 7; position >= 0; position--) begin
      i2c_bit(value[position], seen);
    end
    i2c_bit(1'b1, seen);
    check(seen === 1'b0, $sformatf("no acknowledge of %s (SDA %b)", what, seen));
  endtask

  task automatic i2c_read_byte(input bit last, output logic [7:0] value);
    logic seen;
    for (int position = 7; position >= 0; position--) begin
      i2c_bit(1'b1, seen);
      value[position] = seen;
    end
    i2c_bit(last, seen);
  endtask

  // Reads count registers from address first, in one transfer.
  task automatic read_block(input int first, input int count, output logic [15:0] values[$]);
    logic [7:0] high;
    logic [7:0] low;
    values = {};
    i2c_start();
    i2c_write_byte(DEVICE_WRITE, "the device address");
    i2c_write_byte(first[15:8], "the register address");
    i2c_write_byte(first[7:0], "the register address");
    i2c_start();
    i2c_write_byte(DEVICE_READ, "the device address for reading");
    for (int index = 0; index < count; index++) begin
      i2c_read_byte(1'b0, high);
      i2c_read_byte(index == count - 1, low);
      values.push_back({high, low});
    end
    i2c_stop();
  endtask
