// Triplicated configuration registers, status, counters and the I2C target that reaches them.
module fv_config
  import fv_pkg::*;
  import fv_config_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic        [TMR_COPIES-1:0]      i_rst_tmr_n,
    // Only the phase is read, to count crossings for the search late bound.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                         i_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [           2:0]      i_i2c_address,
    input  logic                              i_scl,
    input  logic                              i_sda,
    output logic                              o_sda_oe,
    input  count_sums_t                       i_count_steps,
    input  logic        [    PIXELS-1:0][7:0] i_lost_count,
    output logic                              o_lost_clear,
    input  logic                              i_busy,
    output config_t                           o_config
);

  localparam int TMR_REGISTERS = 2 + 2 * COLUMNS;
  localparam int MASK_W = ROWS;

  logic [TMR_REGISTERS-1:0] mismatch;
  logic                     target_mismatch;

  function automatic int limit(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // I2C TARGET
  logic                  write;
  logic [REGISTER_W-1:0] address;
  logic [REGISTER_W-1:0] write_data;
  logic [REGISTER_W-1:0] read_data;

  fv_i2c_target u_target (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rst_tmr_n     (i_rst_tmr_n),
      .i_device_address(i_i2c_address),
      .i_scl           (i_scl),
      .i_sda           (i_sda),
      .o_sda_oe        (o_sda_oe),
      .o_write         (write),
      .o_address       (address),
      .o_write_data    (write_data),
      .i_read_data     (read_data),
      .o_mismatch      (target_mismatch)
  );

  // SETTINGS
  // A written field is clamped into its range. Bits outside the fields are dropped.
  settings_t settings_r;
  settings_t settings_nxt;

  always_comb begin
    int latency;
    int rate;
    int source;
    int threshold;
    int cal_delay;
    int orbit_length;
    int busy_free;
    latency = 0;
    rate = 0;
    source = 0;
    threshold = 0;
    cal_delay = 0;
    orbit_length = 0;
    busy_free = 0;
    settings_nxt = settings_r;
    if (write) begin
      unique case (address)
        ADDRESS_LATENCY: begin
          latency = int'(write_data[LATENCY_W-1:0]);
          settings_nxt.latency = LATENCY_W'(limit(latency, LATENCY_MIN, LATENCY_MAX));
        end
        ADDRESS_WINDOW: begin
          settings_nxt.window_before = write_data[WINDOW_W-1:0];
          settings_nxt.window_after  = write_data[4+:WINDOW_W];
        end
        ADDRESS_LATE_BOUND: begin
          settings_nxt.late_bound = write_data[LATE_BOUND_W-1:0];
        end
        ADDRESS_LINK_RATE: begin
          rate = int'(write_data[RATE_W-1:0]);
          settings_nxt.rate = RATE_W'(limit(rate, RATE_320, RATE_1280));
        end
        ADDRESS_TRIGGER_SOURCE: begin
          source = int'(write_data[SOURCE_W-1:0]);
          settings_nxt.source = SOURCE_W'(limit(source, SOURCE_EXTERNAL, SOURCE_CALIBRATION));
        end
        ADDRESS_SELF_THRESHOLD: begin
          threshold = int'(write_data[HIT_COUNT_W-1:0]);
          settings_nxt.self_threshold =
              HIT_COUNT_W'(limit(threshold, SELF_THRESHOLD_MIN, SELF_THRESHOLD_MAX));
        end
        ADDRESS_CAL_DELAY: begin
          cal_delay = int'(write_data[CAL_DELAY_W-1:0]);
          settings_nxt.cal_delay = CAL_DELAY_W'(limit(cal_delay, CAL_DELAY_MIN, CAL_DELAY_MAX));
        end
        ADDRESS_ORBIT_LENGTH: begin
          orbit_length = int'(write_data[ORBIT_W-1:0]);
          settings_nxt.orbit_length = ORBIT_W'(limit(orbit_length, ORBIT_MIN, ORBIT_MAX));
        end
        ADDRESS_RING_BUSY_FREE: begin
          busy_free = int'(write_data[RING_PTR_W-1:0]);
          settings_nxt.ring_busy_free = RING_PTR_W'(limit(busy_free, 0, RING_BUSY_FREE_MAX));
        end
        default: begin
        end
      endcase
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(settings_t)),
      .RESET_VALUE(SETTINGS_RESET)
  ) u_settings (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (settings_nxt),
      .o_q       (settings_r),
      .o_mismatch(mismatch[0])
  );

  // PIXEL MASKS AND INJECTION ENABLES
  logic [COLUMNS-1:0][MASK_W-1:0] pixel_mask_r;
  logic [COLUMNS-1:0][MASK_W-1:0] inject_enable_r;

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    logic [MASK_W-1:0] pixel_mask_nxt;
    logic [MASK_W-1:0] inject_enable_nxt;

    assign pixel_mask_nxt = (write && address == ADDRESS_PIXEL_MASK + REGISTER_W'(c)) ?
        write_data : pixel_mask_r[c];
    assign inject_enable_nxt = (write && address == ADDRESS_INJECT_ENABLE + REGISTER_W'(c)) ?
        write_data : inject_enable_r[c];

    fv_tmr_reg #(
        .WIDTH(MASK_W)
    ) u_pixel_mask (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_tmr_n),
        .i_d       (pixel_mask_nxt),
        .o_q       (pixel_mask_r[c]),
        .o_mismatch(mismatch[2+c])
    );

    fv_tmr_reg #(
        .WIDTH(MASK_W)
    ) u_inject_enable (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_tmr_n),
        .i_d       (inject_enable_nxt),
        .o_q       (inject_enable_r[c]),
        .o_mismatch(mismatch[2+COLUMNS+c])
    );
  end

  // SEARCH LATE BOUND
  // A raised bound is taken at once. A lowered one keeps the old largest bound for
  // SEARCH_HOLD_CROSSINGS crossings, and a further lowering restarts that count.
  localparam search_bound_t BOUND_RESET = '{bound: LATE_BOUND_W'(LATE_BOUND_RESET), hold: '0};

  search_bound_t                    bound_r;
  search_bound_t                    bound_nxt;
  logic          [LATE_BOUND_W-1:0] late_bound_new;
  logic                             lowering;

  assign late_bound_new = settings_nxt.late_bound;
  assign lowering = late_bound_new < settings_r.late_bound;

  always_comb begin
    bound_nxt = bound_r;
    if (lowering) begin
      bound_nxt.hold = HOLD_W'(SEARCH_HOLD_CROSSINGS);
    end else if (bound_r.hold != '0) begin
      bound_nxt.bound = (late_bound_new > bound_r.bound) ? late_bound_new : bound_r.bound;
      if (i_timebase.phase0) begin
        bound_nxt.hold = bound_r.hold - 1'b1;
        if (bound_r.hold == HOLD_W'(1)) begin
          bound_nxt.bound = late_bound_new;
        end
      end
    end else begin
      bound_nxt.bound = late_bound_new;
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(search_bound_t)),
      .RESET_VALUE(BOUND_RESET)
  ) u_search_bound (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (bound_nxt),
      .o_q       (bound_r),
      .o_mismatch(mismatch[1])
  );

  // CLEAR PULSES
  logic clear_counters_r;
  logic clear_sticky_r;
  logic lost_clear_r;
  logic clear_write;

  assign clear_write = write && address == ADDRESS_CLEAR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_counters_r <= 1'b0;
      clear_sticky_r <= 1'b0;
      lost_clear_r <= 1'b0;
    end else begin
      clear_counters_r <= clear_write && write_data[CLEAR_COUNTERS];
      clear_sticky_r <= clear_write && write_data[CLEAR_STICKY];
      lost_clear_r <= clear_write && write_data[CLEAR_LOST];
    end
  end

  assign o_lost_clear = lost_clear_r;

  // COUNTERS AND STATUS
  // The unit counts its own triplication mismatches, since it has no step output.
  count_sums_t                               steps;
  logic        [COUNTERS-1:0][COUNTER_W-1:0] counters;
  logic        [STICKY_W-1:0]                sticky;

  always_comb begin
    steps = i_count_steps;
    steps[COUNT_TMR_CONFIG] = steps[COUNT_TMR_CONFIG] +
        COUNT_SUM_W'((|mismatch) || target_mismatch);
  end

  fv_status_counters u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_count_steps   (steps),
      .i_clear_counters(clear_counters_r),
      .i_clear_sticky  (clear_sticky_r),
      .o_counters      (counters),
      .o_sticky        (sticky)
  );

  // READ
  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int COUNTER_SLOTS = 1 << COUNTER_INDEX_W;

  logic [     REGISTER_W-1:0] status;
  logic [     REGISTER_W-1:0] counter_offset;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [       COLUMN_W-1:0] column;

  assign status = REGISTER_W'({i_busy, (STATUS_BUSY - STICKY_W)'(0), sticky});
  assign counter_offset = address - ADDRESS_COUNTER;
  assign counter_index = counter_offset[COUNTER_INDEX_W-1:0];

  // padded to a power of two, so the index cannot run past the table
  logic [COUNTER_SLOTS-1:0][COUNTER_W-1:0] counter_table;

  assign counter_table = {{((COUNTER_SLOTS - COUNTERS) * COUNTER_W) {1'b0}}, counters};
  assign column = address[COLUMN_W-1:0];

  always_comb begin
    read_data = '0;
    if (address[15:8] == ADDRESS_LOST_COUNT[15:8]) begin
      read_data = REGISTER_W'(i_lost_count[address[7:0]]);
    end else if (address[15:COLUMN_W] == ADDRESS_PIXEL_MASK[15:COLUMN_W]) begin
      read_data = pixel_mask_r[column];
    end else if (address[15:COLUMN_W] == ADDRESS_INJECT_ENABLE[15:COLUMN_W]) begin
      read_data = inject_enable_r[column];
    end else if (address >= ADDRESS_COUNTER && counter_offset < REGISTER_W'(COUNTERS)) begin
      read_data = counter_table[counter_index];
    end else begin
      unique case (address)
        ADDRESS_CHIP_ID: read_data = CHIP_ID_VALUE;
        ADDRESS_LATENCY: read_data = REGISTER_W'(settings_r.latency);
        ADDRESS_WINDOW: begin
          read_data = REGISTER_W'({settings_r.window_after, 1'b0, settings_r.window_before});
        end
        ADDRESS_LATE_BOUND: read_data = REGISTER_W'(settings_r.late_bound);
        ADDRESS_LINK_RATE: read_data = REGISTER_W'(settings_r.rate);
        ADDRESS_TRIGGER_SOURCE: read_data = REGISTER_W'(settings_r.source);
        ADDRESS_SELF_THRESHOLD: read_data = REGISTER_W'(settings_r.self_threshold);
        ADDRESS_CAL_DELAY: read_data = REGISTER_W'(settings_r.cal_delay);
        ADDRESS_ORBIT_LENGTH: read_data = REGISTER_W'(settings_r.orbit_length);
        ADDRESS_RING_BUSY_FREE: read_data = REGISTER_W'(settings_r.ring_busy_free);
        ADDRESS_STATUS: read_data = status;
        ADDRESS_SEARCH_LATE_BOUND: read_data = REGISTER_W'(bound_r.bound);
        default: read_data = '0;
      endcase
    end
  end

  // CONFIGURATION
  assign o_config.latency = settings_r.latency;
  assign o_config.window_before = settings_r.window_before;
  assign o_config.window_after = settings_r.window_after;
  assign o_config.late_bound = settings_r.late_bound;
  assign o_config.search_late_bound = bound_r.bound;
  assign o_config.rate = settings_r.rate;
  assign o_config.source = settings_r.source;
  assign o_config.self_threshold = settings_r.self_threshold;
  assign o_config.cal_delay = settings_r.cal_delay;
  assign o_config.orbit_length = settings_r.orbit_length;
  assign o_config.ring_busy_free = settings_r.ring_busy_free;
  assign o_config.pixel_mask = pixel_mask_r;
  assign o_config.inject_enable = inject_enable_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_search_bound_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_r.bound >= settings_r.late_bound);

  a_settings_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settings_r.latency >= LATENCY_W'(LATENCY_MIN) && settings_r.latency <= LATENCY_W'(LATENCY_MAX)
    && settings_r.orbit_length >= ORBIT_W'(ORBIT_MIN) && settings_r.source <= SOURCE_CALIBRATION
    && settings_r.rate <= RATE_1280 && settings_r.cal_delay >= CAL_DELAY_W'(CAL_DELAY_MIN)
    && settings_r.self_threshold >= HIT_COUNT_W'(SELF_THRESHOLD_MIN)
    && settings_r.self_threshold <= HIT_COUNT_W'(SELF_THRESHOLD_MAX)
    && settings_r.ring_busy_free <= RING_PTR_W'(RING_BUSY_FREE_MAX));
`endif

endmodule
