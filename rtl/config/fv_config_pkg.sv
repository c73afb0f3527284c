// Register map, field limits and local types of the configuration and status unit.
package fv_config_pkg;

  import fv_pkg::*;

  localparam int REGISTER_W = 16;
  localparam int BYTE_W = 8;
  localparam logic [3:0] DEVICE_ADDRESS_BASE = 4'b1110;  // upper bits of the I2C address
  localparam logic [REGISTER_W-1:0] CHIP_ID_VALUE = 16'hF5C0;

  // REGISTER ADDRESSES
  localparam logic [REGISTER_W-1:0] ADDRESS_CHIP_ID = 16'h0000;
  localparam logic [REGISTER_W-1:0] ADDRESS_LATENCY = 16'h0001;
  localparam logic [REGISTER_W-1:0] ADDRESS_WINDOW = 16'h0002;
  localparam logic [REGISTER_W-1:0] ADDRESS_LATE_BOUND = 16'h0003;
  localparam logic [REGISTER_W-1:0] ADDRESS_LINK_RATE = 16'h0004;
  localparam logic [REGISTER_W-1:0] ADDRESS_TRIGGER_SOURCE = 16'h0005;
  localparam logic [REGISTER_W-1:0] ADDRESS_SELF_THRESHOLD = 16'h0006;
  localparam logic [REGISTER_W-1:0] ADDRESS_CAL_DELAY = 16'h0007;
  localparam logic [REGISTER_W-1:0] ADDRESS_ORBIT_LENGTH = 16'h0008;
  localparam logic [REGISTER_W-1:0] ADDRESS_RING_BUSY_FREE = 16'h0009;
  localparam logic [REGISTER_W-1:0] ADDRESS_CLEAR = 16'h000A;
  localparam logic [REGISTER_W-1:0] ADDRESS_STATUS = 16'h000B;
  localparam logic [REGISTER_W-1:0] ADDRESS_SEARCH_LATE_BOUND = 16'h000C;
  localparam logic [REGISTER_W-1:0] ADDRESS_PIXEL_MASK = 16'h0010;  // + column
  localparam logic [REGISTER_W-1:0] ADDRESS_INJECT_ENABLE = 16'h0020;  // + column
  localparam logic [REGISTER_W-1:0] ADDRESS_COUNTER = 16'h0040;  // + counter
  localparam logic [REGISTER_W-1:0] ADDRESS_LOST_COUNT = 16'h0100;  // + pixel

  // FIELD LIMITS
  localparam int LATENCY_RESET = 480;
  localparam int WINDOW_RESET = 1;
  localparam int LATE_BOUND_RESET = 8;
  localparam int SELF_THRESHOLD_MIN = 1;
  localparam int SELF_THRESHOLD_MAX = 256;
  localparam int SELF_THRESHOLD_RESET = 16;
  localparam int CAL_DELAY_MIN = 16;
  localparam int CAL_DELAY_MAX = 511;
  localparam int CAL_DELAY_RESET = 481;
  localparam int ORBIT_MIN = 16;
  localparam int ORBIT_MAX = 4095;
  localparam int ORBIT_RESET = 3564;
  localparam int RING_BUSY_FREE_MAX = RING_DEPTH;
  localparam int RING_BUSY_FREE_RESET = 128;
  localparam int SEARCH_HOLD_CROSSINGS = TAG_MODULUS;  // a lowered late bound reaches searches after this

  // CLEAR AND STATUS BITS
  localparam int CLEAR_COUNTERS = 0;
  localparam int CLEAR_LOST = 1;
  localparam int CLEAR_STICKY = 2;

  localparam int STICKY_OFF_ORBIT = 0;
  localparam int STICKY_STROBE_ERROR = 1;
  localparam int STICKY_COMMAND_ERROR = 2;
  localparam int STICKY_UNCORRECTABLE = 3;
  localparam int STICKY_TMR_MISMATCH = 4;
  localparam int STICKY_W = 5;
  localparam int STATUS_BUSY = 8;

  // Scalar settings kept in three copies
  typedef struct packed {
    logic [LATENCY_W-1:0]    latency;
    logic [WINDOW_W-1:0]     window_before;
    logic [WINDOW_W-1:0]     window_after;
    logic [LATE_BOUND_W-1:0] late_bound;
    logic [RATE_W-1:0]       rate;
    logic [SOURCE_W-1:0]     source;
    logic [HIT_COUNT_W-1:0]  self_threshold;
    logic [CAL_DELAY_W-1:0]  cal_delay;
    logic [ORBIT_W-1:0]      orbit_length;
    logic [RING_PTR_W-1:0]   ring_busy_free;
  } settings_t;

  localparam settings_t SETTINGS_RESET = '{
      latency: LATENCY_W'(LATENCY_RESET),
      window_before: WINDOW_W'(WINDOW_RESET),
      window_after: WINDOW_W'(WINDOW_RESET),
      late_bound: LATE_BOUND_W'(LATE_BOUND_RESET),
      rate: RATE_1280,
      source: SOURCE_EXTERNAL,
      self_threshold: HIT_COUNT_W'(SELF_THRESHOLD_RESET),
      cal_delay: CAL_DELAY_W'(CAL_DELAY_RESET),
      orbit_length: ORBIT_W'(ORBIT_RESET),
      ring_busy_free: RING_PTR_W'(RING_BUSY_FREE_RESET)
  };

  localparam int HOLD_W = $clog2(SEARCH_HOLD_CROSSINGS + 1);

  typedef struct packed {
    logic [LATE_BOUND_W-1:0] bound;
    logic [HOLD_W-1:0]       hold;   // crossings left before a lowered bound reaches searches
  } search_bound_t;

  // I2C TARGET
  typedef enum logic [1:0] {
    I2C_IDLE,     // bus free or not addressed, waiting for a START
    I2C_ADDRESS,  // device address and direction byte
    I2C_WRITE,    // register address and data bytes from the master
    I2C_READ      // data bytes to the master
  } i2c_state_e;

  typedef enum logic [1:0] {
    BYTE_ADDRESS_HIGH,
    BYTE_ADDRESS_LOW,
    BYTE_DATA_HIGH,
    BYTE_DATA_LOW
  } i2c_byte_e;

  localparam int BIT_COUNT_W = 4;
  localparam int CONDITION_W = 4;

  typedef struct packed {
    i2c_state_e             state;
    i2c_byte_e              byte_index;
    logic [BIT_COUNT_W-1:0] bit_count;       // SCL rises in this byte; 9 after the acknowledge bit
    logic                   read;            // direction bit of the address byte
    logic                   master_ack;      // acknowledge bit sampled from the master
    logic                   loading;         // read data arrive in this cycle
    logic                   sda_oe;
    logic [CONDITION_W-1:0] condition_wait;  // SCL must stay high this long after an SDA edge
    logic                   condition_stop;  // the waiting SDA edge was a rise
    logic                   write;           // register write request
    logic [REGISTER_W-1:0]  pointer;         // register address, advanced per register
  } i2c_target_state_t;

endpackage
