// Registers, coefficient access, counters and I2C target of the cluster engine.
module fv_cluster_config
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic            [      TMR_COPIES-1:0]                   i_rst_tmr_n,
    input  logic            [                 2:0]                   i_i2c_address,
    input  logic                                                     i_scl,
    input  logic                                                     i_sda,
    output logic                                                     o_sda_oe,
    output cluster_config_t                                          o_config,
    output coef_request_t                                            o_coef_request,
    input  coef_response_t                                           i_coef_response,
    input  logic            [     STORE_PTR_W-1:0]                   i_store_level,
    input  logic            [CLUSTER_COUNTERS-1:0][COUNT_STEP_W-1:0] i_count_steps,
    output logic                                                     o_mismatch
);

  localparam int COUNTER_INDEX_W = $clog2(CLUSTER_COUNTERS);

  localparam cluster_config_t CONFIG_RESET = '{
      settings: '{
          singles: MODE_RESET[MODE_SINGLES],
          correct: MODE_RESET[MODE_CORRECT],
          time_cut: TIME_CUT_W'(TIME_CUT_RESET)
      },
      cal_min: CAL_W'(CAL_MIN_RESET),
      cal_max: CAL_W'(CAL_MAX_RESET),
      bin_default: BIN_W'(BIN_DEFAULT_RESET)
  };

  // Coefficient access steps, each bit a one-cycle request except waiting
  typedef struct packed {
    logic load;     // send a load request for the address register
    logic commit;   // send a commit, then advance the address and load
    logic waiting;  // a load was sent and its response is still to come
  } coef_control_t;

  // The counter block is addressed by the low address bits alone.
  if (CLUSTER_COUNTERS != (1 << COUNTER_INDEX_W) ||
      ADDRESS_COUNTER[COUNTER_INDEX_W-1:0] != '0) begin : g_counter_map_error
    $fatal(1, "fv_cluster_config: the counter block must be aligned to a power of two");
  end

  logic                  target_mismatch;
  logic                  config_mismatch;
  logic                  address_mismatch;
  logic                  data_mismatch;
  logic                  control_mismatch;

  // I2C TARGET
  logic                  write;
  logic [REGISTER_W-1:0] address;
  logic [REGISTER_W-1:0] write_data;
  logic [REGISTER_W-1:0] read_data;

  fv_i2c_target #(
      .DEVICE_BASE(CLUSTER_DEVICE_BASE)
  ) u_target (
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
  cluster_config_t config_r;
  cluster_config_t config_nxt;

  always_comb begin
    config_nxt = config_r;
    if (write) begin
      unique case (address)
        ADDRESS_MODE: begin
          config_nxt.settings.singles = write_data[MODE_SINGLES];
          config_nxt.settings.correct = write_data[MODE_CORRECT];
        end
        ADDRESS_TIME_CUT: config_nxt.settings.time_cut = write_data[TIME_CUT_W-1:0];
        ADDRESS_CAL_MIN: begin
          config_nxt.cal_min = (write_data[CAL_W-1:0] < CAL_W'(CAL_FLOOR)) ?
              CAL_W'(CAL_FLOOR) : write_data[CAL_W-1:0];
        end
        ADDRESS_CAL_MAX: config_nxt.cal_max = write_data[CAL_W-1:0];
        ADDRESS_BIN_DEFAULT: config_nxt.bin_default = write_data[BIN_W-1:0];
        default: begin
        end
      endcase
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(cluster_config_t)),
      .RESET_VALUE(CONFIG_RESET)
  ) u_config (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (config_nxt),
      .o_q       (config_r),
      .o_mismatch(config_mismatch)
  );

  assign o_config = config_r;

  // COEFFICIENT ACCESS
  // A response is taken only while a load is outstanding and no coefficient register is written
  // in that cycle, so a late answer never overwrites a newer write.
  logic          [COEF_ADDR_W-1:0] coef_address_r;
  logic          [COEF_ADDR_W-1:0] coef_address_nxt;
  logic          [COEF_DATA_W-1:0] coef_data_r;
  logic          [COEF_DATA_W-1:0] coef_data_nxt;
  coef_control_t                   control_r;
  coef_control_t                   control_nxt;
  logic                            coef_write;
  logic                            take_response;

  assign coef_write = write && (address == ADDRESS_COEF_ADDRESS || address == ADDRESS_COEF_C0 ||
      address == ADDRESS_COEF_C1 || address == ADDRESS_COEF_C2);
  assign take_response = control_r.waiting && i_coef_response.valid && !coef_write;

  always_comb begin
    coef_address_nxt = coef_address_r;
    coef_data_nxt = coef_data_r;
    control_nxt = '{load: 1'b0, commit: 1'b0, waiting: control_r.waiting || control_r.load};

    if (take_response) begin
      coef_data_nxt = i_coef_response.data;
      control_nxt.waiting = 1'b0;
    end

    // next pixel after a commit
    if (control_r.commit) begin
      coef_address_nxt = coef_address_r + 1'b1;
      control_nxt.load = 1'b1;
    end

    if (coef_write) begin
      control_nxt.waiting = 1'b0;
      unique case (address)
        ADDRESS_COEF_ADDRESS: begin
          coef_address_nxt = write_data[COEF_ADDR_W-1:0];
          control_nxt.load = 1'b1;
        end
        ADDRESS_COEF_C0: coef_data_nxt[0*COEF_W+:COEF_W] = write_data[COEF_W-1:0];
        ADDRESS_COEF_C1: coef_data_nxt[1*COEF_W+:COEF_W] = write_data[COEF_W-1:0];
        default: begin
          coef_data_nxt[2*COEF_W+:COEF_W] = write_data[COEF_W-1:0];
          control_nxt.commit = 1'b1;
        end
      endcase
    end
  end

  fv_tmr_reg #(
      .WIDTH(COEF_ADDR_W)
  ) u_coef_address (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (coef_address_nxt),
      .o_q       (coef_address_r),
      .o_mismatch(address_mismatch)
  );

  fv_tmr_reg #(
      .WIDTH(COEF_DATA_W)
  ) u_coef_data (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (coef_data_nxt),
      .o_q       (coef_data_r),
      .o_mismatch(data_mismatch)
  );

  fv_tmr_reg #(
      .WIDTH($bits(coef_control_t))
  ) u_coef_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (control_nxt),
      .o_q       (control_r),
      .o_mismatch(control_mismatch)
  );

  assign o_coef_request.load = control_r.load;
  assign o_coef_request.commit = control_r.commit;
  assign o_coef_request.address = coef_address_r;
  assign o_coef_request.data = coef_data_r;

  assign o_mismatch = |{
          target_mismatch, config_mismatch, address_mismatch, data_mismatch, control_mismatch
      };

  // COUNTERS AND STATUS
  logic                                       clear_write;
  logic [CLUSTER_COUNTERS-1:0][COUNTER_W-1:0] counters;
  logic [        STICKY_W-1:0]                sticky;

  assign clear_write = write && address == ADDRESS_CLEAR;

  fv_cluster_counters u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_count_steps   (i_count_steps),
      .i_clear_counters(clear_write && write_data[CLEAR_COUNTERS]),
      .i_clear_sticky  (clear_write && write_data[CLEAR_STICKY]),
      .o_counters      (counters),
      .o_sticky        (sticky)
  );

  // READ
  logic [COUNTER_INDEX_W-1:0] counter_index;

  assign counter_index = address[COUNTER_INDEX_W-1:0];

  always_comb begin
    read_data = '0;
    if (address[REGISTER_W-1:COUNTER_INDEX_W] == ADDRESS_COUNTER[REGISTER_W-1:COUNTER_INDEX_W]) begin
      read_data = counters[counter_index];
    end else begin
      unique case (address)
        ADDRESS_ID: read_data = ENGINE_ID;
        ADDRESS_MODE: begin
          read_data = REGISTER_W'({config_r.settings.correct, config_r.settings.singles});
        end
        ADDRESS_TIME_CUT: read_data = REGISTER_W'(config_r.settings.time_cut);
        ADDRESS_CAL_MIN: read_data = REGISTER_W'(config_r.cal_min);
        ADDRESS_CAL_MAX: read_data = REGISTER_W'(config_r.cal_max);
        ADDRESS_BIN_DEFAULT: read_data = REGISTER_W'(config_r.bin_default);
        ADDRESS_COEF_ADDRESS: read_data = REGISTER_W'(coef_address_r);
        ADDRESS_COEF_C0: read_data = coef_data_r[0*COEF_W+:COEF_W];
        ADDRESS_COEF_C1: read_data = coef_data_r[1*COEF_W+:COEF_W];
        ADDRESS_COEF_C2: read_data = coef_data_r[2*COEF_W+:COEF_W];
        ADDRESS_STATUS: read_data = REGISTER_W'(sticky);
        ADDRESS_STORE_LEVEL: read_data = REGISTER_W'(i_store_level);
        default: read_data = '0;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cal_min_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) config_r.cal_min >= CAL_W'(CAL_FLOOR));

  a_one_request_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_coef_request.load && o_coef_request.commit));

  a_commit_then_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_request.commit && !write |=> o_coef_request.load &&
      o_coef_request.address == $past(
      o_coef_request.address
  ) + 1'b1);

  a_store_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_store_level <= STORE_PTR_W'(STORE_DEPTH));
`endif

endmodule
