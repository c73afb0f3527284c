// I2C target with 16-bit register addresses and auto-increment.
module fv_i2c_target
  import fv_pkg::*;
  import fv_config_pkg::*;
#(
    parameter logic [3:0] DEVICE_BASE = DEVICE_ADDRESS_BASE  // upper bits of the 7-bit address
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic [           2:0] i_device_address,  // low bits of the 7-bit address, static
    input  logic                  i_scl,
    input  logic                  i_sda,
    output logic                  o_sda_oe,          // 1 pulls SDA low
    output logic                  o_write,           // pulse: write o_write_data to o_address
    output logic [REGISTER_W-1:0] o_address,
    output logic [REGISTER_W-1:0] o_write_data,
    input  logic [REGISTER_W-1:0] i_read_data,       // register at o_address, combinational
    output logic                  o_mismatch
);

  // Spikes up to 50 ns are rejected at 80 MHz.
  localparam int FILTER_CYCLES = 5;

  // An SDA edge under a high SCL is a START or STOP only if SCL then stays high for 150 ns. A
  // master may change SDA as it pulls SCL low, and a slow SCL fall (up to 120 ns in fast-mode
  // plus) then shows the SDA edge first. The wait must stay well below the 260 ns START hold
  // time of fast-mode plus.
  localparam int CONDITION_CYCLES = 12;

  localparam int FILTERS = 2;

  logic [FILTERS-1:0] mismatch;
  logic               state_mismatch;

  // SYNCHRONIZERS
  // The pins are sampled in reset too, so the filters start from the real bus levels. A reset
  // value would read as an edge wherever a line is low when reset ends.
  logic [        4:0] pins;

  fv_sync #(
      .WIDTH (5),
      .STAGES(2)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    ({i_device_address, i_scl, i_sda}),
      .o_q    (pins)
  );

  // FILTERS
  logic scl;
  logic scl_rise;
  logic scl_fall;
  logic sda;
  logic sda_rise;
  logic sda_fall;

  fv_i2c_filter #(
      .STABLE_CYCLES(FILTER_CYCLES)
  ) u_scl_filter (
      .i_clk      (i_clk),
      .i_rst_tmr_n(i_rst_tmr_n),
      .i_line     (pins[1]),
      .o_level    (scl),
      .o_rise     (scl_rise),
      .o_fall     (scl_fall),
      .o_mismatch (mismatch[0])
  );

  fv_i2c_filter #(
      .STABLE_CYCLES(FILTER_CYCLES)
  ) u_sda_filter (
      .i_clk      (i_clk),
      .i_rst_tmr_n(i_rst_tmr_n),
      .i_line     (pins[0]),
      .o_level    (sda),
      .o_rise     (sda_rise),
      .o_fall     (sda_fall),
      .o_mismatch (mismatch[1])
  );

  // TRIPLICATED STATE
  i2c_target_state_t state_r;
  i2c_target_state_t state_nxt;

  fv_tmr_reg #(
      .WIDTH($bits(i2c_target_state_t))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (state_nxt),
      .o_q       (state_r),
      .o_mismatch(state_mismatch)
  );

  assign o_mismatch = state_mismatch || (|mismatch);

  // BUS CONDITIONS
  logic condition_done;
  logic start;
  logic stop;

  assign condition_done = state_r.condition_wait == CONDITION_W'(1) && scl && !scl_fall;
  assign start = condition_done && !state_r.condition_stop;
  assign stop = condition_done && state_r.condition_stop;

  // DATA REGISTERS
  logic [    BYTE_W-1:0] receive_r;
  logic [    BYTE_W-1:0] receive_nxt;
  logic [    BYTE_W-1:0] address_high_r;
  logic [    BYTE_W-1:0] data_high_r;
  logic [REGISTER_W-1:0] transmit_r;
  logic [REGISTER_W-1:0] address_r;
  logic [REGISTER_W-1:0] address_nxt;
  logic [REGISTER_W-1:0] write_data_r;
  logic                  capture_address_high;
  logic                  capture_data_high;
  logic                  request_read;
  logic                  request_write;

  // SEQUENCE
  logic                  address_match;
  logic [           2:0] bit_select;
  logic                  transmit_bit;

  assign address_match = receive_r[BYTE_W-1:1] == {DEVICE_BASE, pins[4:2]};

  // bit_count rises seen so far pick the next bit, MSB first
  assign bit_select = 3'(BYTE_W - 1) - state_r.bit_count[2:0];
  assign transmit_bit = transmit_r[{state_r.byte_index==BYTE_DATA_HIGH, bit_select}];

  always_comb begin
    state_nxt = state_r;
    state_nxt.write = 1'b0;
    state_nxt.loading = 1'b0;
    receive_nxt = receive_r;

    // an SDA edge under a high SCL starts the wait, SCL going low cancels it
    if ((sda_rise || sda_fall) && scl && !scl_fall) begin
      state_nxt.condition_wait = CONDITION_W'(CONDITION_CYCLES);
      state_nxt.condition_stop = sda_rise;
    end else if (!scl || scl_fall) begin
      state_nxt.condition_wait = '0;
    end else if (state_r.condition_wait != '0) begin
      state_nxt.condition_wait = state_r.condition_wait - 1'b1;
    end

    capture_address_high = 1'b0;
    capture_data_high = 1'b0;
    request_read = 1'b0;
    request_write = 1'b0;

    if (start) begin
      state_nxt.state = I2C_ADDRESS;
      state_nxt.bit_count = '0;
      state_nxt.sda_oe = 1'b0;
    end else if (stop) begin
      state_nxt.state = I2C_IDLE;
      state_nxt.bit_count = '0;
      state_nxt.sda_oe = 1'b0;
    end else if (state_r.state != I2C_IDLE) begin

      // rising SCL: data bits in, the master acknowledge of a read byte
      if (scl_rise) begin
        if (state_r.bit_count < BIT_COUNT_W'(BYTE_W)) begin
          receive_nxt = {receive_r[BYTE_W-2:0], sda};
          state_nxt.bit_count = state_r.bit_count + 1'b1;
        end else begin
          state_nxt.master_ack = !sda;
          state_nxt.bit_count  = BIT_COUNT_W'(BYTE_W + 1);
        end
      end

      // falling SCL: drive the next bit or the acknowledge
      if (scl_fall) begin
        if (state_r.bit_count == BIT_COUNT_W'(BYTE_W)) begin
          unique case (state_r.state)
            I2C_ADDRESS: begin
              if (address_match) begin
                state_nxt.sda_oe = 1'b1;
                state_nxt.read   = receive_r[0];
              end else begin
                state_nxt.state = I2C_IDLE;
              end
            end
            I2C_WRITE: begin
              state_nxt.sda_oe = 1'b1;
              unique case (state_r.byte_index)
                BYTE_ADDRESS_HIGH: begin
                  capture_address_high = 1'b1;
                  state_nxt.byte_index = BYTE_ADDRESS_LOW;
                end
                BYTE_ADDRESS_LOW: begin
                  state_nxt.pointer = {address_high_r, receive_r};
                  state_nxt.byte_index = BYTE_DATA_HIGH;
                end
                BYTE_DATA_HIGH: begin
                  capture_data_high = 1'b1;
                  state_nxt.byte_index = BYTE_DATA_LOW;
                end
                BYTE_DATA_LOW: begin
                  request_write = 1'b1;
                  state_nxt.write = 1'b1;
                  state_nxt.pointer = state_r.pointer + 1'b1;
                  state_nxt.byte_index = BYTE_DATA_HIGH;
                end
              endcase
            end
            default: begin
              state_nxt.sda_oe = 1'b0;
            end
          endcase
        end else if (state_r.bit_count == BIT_COUNT_W'(BYTE_W + 1)) begin
          state_nxt.bit_count = '0;
          state_nxt.sda_oe = 1'b0;
          unique case (state_r.state)
            I2C_ADDRESS: begin
              if (state_r.read) begin
                state_nxt.state = I2C_READ;
                state_nxt.byte_index = BYTE_DATA_HIGH;
                request_read = 1'b1;
              end else begin
                state_nxt.state = I2C_WRITE;
                state_nxt.byte_index = BYTE_ADDRESS_HIGH;
              end
            end
            I2C_READ: begin
              if (!state_r.master_ack) begin
                state_nxt.state = I2C_IDLE;
              end else if (state_r.byte_index == BYTE_DATA_HIGH) begin
                state_nxt.byte_index = BYTE_DATA_LOW;
                state_nxt.sda_oe = !transmit_r[BYTE_W-1];
              end else begin
                state_nxt.byte_index = BYTE_DATA_HIGH;
                request_read = 1'b1;
              end
            end
            default: begin
            end
          endcase
        end else if (state_r.state == I2C_READ && state_r.bit_count != '0) begin
          state_nxt.sda_oe = !transmit_bit;
        end
      end
    end

    // A read takes the register at the pointer, which then advances. The value arrives in the
    // next cycle and its MSB goes out at once.
    if (request_read) begin
      state_nxt.loading = 1'b1;
      state_nxt.pointer = state_r.pointer + 1'b1;
    end
    if (state_r.loading && state_nxt.state == I2C_READ) begin
      state_nxt.sda_oe = !i_read_data[REGISTER_W-1];
    end
  end

  always_comb begin
    address_nxt = address_r;
    if (request_read || request_write) begin
      address_nxt = state_r.pointer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      receive_r <= '0;
      address_high_r <= '0;
      data_high_r <= '0;
      transmit_r <= '0;
      address_r <= '0;
      write_data_r <= '0;
    end else begin
      receive_r <= receive_nxt;
      address_r <= address_nxt;
      if (capture_address_high) begin
        address_high_r <= receive_r;
      end
      if (capture_data_high) begin
        data_high_r <= receive_r;
      end
      if (request_write) begin
        write_data_r <= {data_high_r, receive_r};
      end
      if (state_r.loading) begin
        transmit_r <= i_read_data;
      end
    end
  end

  assign o_sda_oe = state_r.sda_oe;
  assign o_write = state_r.write;
  assign o_address = address_r;
  assign o_write_data = write_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_drive_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sda_oe);

  a_bit_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r.bit_count <= BIT_COUNT_W'(BYTE_W + 1));

  a_write_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |=> !o_write);

  a_idle_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r.state == I2C_IDLE |-> !o_sda_oe);
`endif

endmodule
