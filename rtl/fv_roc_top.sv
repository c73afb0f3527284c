// Top level of the Fairview-ROC readout.
module fv_roc_top
  import fv_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_bc_strobe,
  input  logic [PIXELS-1:0]                 i_fe_hit,
  input  logic [PIXELS-1:0][   TOA_W-1:0]   i_fe_toa,
  input  logic [PIXELS-1:0][   TOT_W-1:0]   i_fe_tot,
  input  logic [PIXELS-1:0][   CAL_W-1:0]   i_fe_cal,
  output logic [PIXELS-1:0]                 o_inject,
  input  logic [COMMAND_W-1:0]              i_command,
  input  logic [         2:0]               i_i2c_address,
  input  logic                              i_scl,
  input  logic                              i_sda,
  output logic                              o_sda_oe,
  output logic [LINK_W-1:0]                 o_link_word,
  output logic                              o_link_valid,
  output logic                              o_busy
);

  // RESET
  logic                                                rst_n;
  logic         [TMR_COPIES-1:0]                       rst_tmr_n;
  logic         [TMR_COPIES-1:0]                       release_tmr_n;

  // SHARED STATE
  timebase_t                                           timebase;
  config_t                                             cfg;
  count_steps_t                                        steps_timing;
  count_steps_t                                        steps_column;
  count_steps_t [ QUADRANTS-1:0]                       steps_collector;
  count_steps_t [ QUADRANTS-1:0]                       steps_ring;
  count_steps_t                                        steps_matcher;
  count_steps_t                                        steps_builder;
  count_steps_t                                        steps_all;

  // TRIGGERS
  logic                                                trigger_valid;
  trigger_t                                            trigger;
  logic                                                ec0;
  logic                                                link_reset;

  // COLUMN BUS
  logic         [   COLUMNS-1:0]                       column_valid;
  column_hit_t  [   COLUMNS-1:0]                       column_hit;
  logic         [   COLUMNS-1:0]                       column_ready;
  logic         [   COLUMNS-1:0]                       column_late;
  logic                                                hit_count_valid;
  logic         [HIT_COUNT_W-1:0]                      hit_count;
  logic         [     TAG_W-1:0]                       hit_count_tag;
  logic                                                lost_clear;
  logic         [    PIXELS-1:0][7:0]                  lost_count;

  // PER QUADRANT
  logic         [ QUADRANTS-1:0]                       write_valid;
  hit_codeword_t [QUADRANTS-1:0]                       write_codeword;
  logic         [ QUADRANTS-1:0][RING_PTR_W-1:0]       write_pointer;
  logic         [ QUADRANTS-1:0][RING_PTR_W-1:0]       retire_pointer;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       retire_crossing;
  logic         [ QUADRANTS-1:0]                       late_valid;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       late_tag;
  logic         [ QUADRANTS-1:0]                       retire_request;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       retire_tag;
  logic         [ QUADRANTS-1:0]                       retire_done;
  index_response_t [QUADRANTS-1:0]                     retire_response;
  logic         [ QUADRANTS-1:0]                       lookup_request;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       lookup_tag;
  logic         [ QUADRANTS-1:0]                       lookup_done;
  index_response_t [QUADRANTS-1:0]                     lookup_response;
  logic         [ QUADRANTS-1:0]                       hold_valid;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       hold_tag;
  logic         [ QUADRANTS-1:0]                       read_valid;
  logic         [ QUADRANTS-1:0][RING_ADDR_W-1:0]      read_address;
  logic         [ QUADRANTS-1:0]                       read_ready;
  logic         [ QUADRANTS-1:0]                       read_data_valid;
  hit_codeword_t [QUADRANTS-1:0]                       read_data;
  loss_range_t  [ QUADRANTS-1:0][LOSS_RANGES-1:0]      drop_ranges;
  logic         [ QUADRANTS-1:0]                       ring_low;

  // EVENT PATH
  logic         [ QUADRANTS-1:0]                       event_valid;
  event_word_t  [ QUADRANTS-1:0]                       event_word;
  logic         [ QUADRANTS-1:0]                       event_pop;
  trigger_head_t                                       head;
  logic                                                head_pop;
  logic                                                busy;

  fv_reset_sync u_reset_sync (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_rst_n    (rst_n),
    .o_rst_tmr_n    (rst_tmr_n),
    .o_release_tmr_n(release_tmr_n)
  );

  // FAST COMMANDS AND TIME BASE
  fv_timing u_timing (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_release_tmr_n  (release_tmr_n),
    .i_bc_strobe      (i_bc_strobe),
    .i_command        (i_command),
    .i_config         (cfg),
    .i_hit_count_valid(hit_count_valid),
    .i_hit_count      (hit_count),
    .i_hit_count_tag  (hit_count_tag),
    .o_timebase       (timebase),
    .o_trigger_valid  (trigger_valid),
    .o_trigger        (trigger),
    .o_ec0            (ec0),
    .o_link_reset     (link_reset),
    .o_inject         (o_inject),
    .o_count_steps    (steps_timing)
  );

  // COLUMN READOUT
  fv_column_readout u_column_readout (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_release_tmr_n  (release_tmr_n),
    .i_timebase       (timebase),
    .i_config         (cfg),
    .i_fe_hit         (i_fe_hit),
    .i_fe_toa         (i_fe_toa),
    .i_fe_tot         (i_fe_tot),
    .i_fe_cal         (i_fe_cal),
    .o_column_valid   (column_valid),
    .o_column_hit     (column_hit),
    .i_column_ready   (column_ready),
    .o_column_late    (column_late),
    .o_hit_count_valid(hit_count_valid),
    .o_hit_count      (hit_count),
    .o_hit_count_tag  (hit_count_tag),
    .i_lost_clear     (lost_clear),
    .o_lost_count     (lost_count),
    .o_count_steps    (steps_column)
  );

  // QUADRANTS
  for (genvar quadrant = 0; quadrant < QUADRANTS; quadrant++) begin : g_quadrant
    localparam int FIRST = quadrant * COLUMNS_PER_QUADRANT;

    fv_quadrant_collector #(
      .QUADRANT(quadrant)
    ) u_collector (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_timebase       (timebase),
      .i_config         (cfg),
      .i_column_valid   (column_valid[FIRST+:COLUMNS_PER_QUADRANT]),
      .i_column_hit     (column_hit[FIRST+:COLUMNS_PER_QUADRANT]),
      .o_column_ready   (column_ready[FIRST+:COLUMNS_PER_QUADRANT]),
      .i_column_late    (column_late[FIRST+:COLUMNS_PER_QUADRANT]),
      .o_write_valid    (write_valid[quadrant]),
      .o_write_codeword (write_codeword[quadrant]),
      .i_write_pointer  (write_pointer[quadrant]),
      .o_late_valid     (late_valid[quadrant]),
      .o_late_tag       (late_tag[quadrant]),
      .i_retire_request (retire_request[quadrant]),
      .i_retire_tag     (retire_tag[quadrant]),
      .o_retire_done    (retire_done[quadrant]),
      .o_retire_response(retire_response[quadrant]),
      .i_lookup_request (lookup_request[quadrant]),
      .i_lookup_tag     (lookup_tag[quadrant]),
      .o_lookup_done    (lookup_done[quadrant]),
      .o_lookup_response(lookup_response[quadrant]),
      .o_count_steps    (steps_collector[quadrant])
    );

    fv_ring_manager #(
      .QUADRANT(quadrant)
    ) u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_timebase       (timebase),
      .i_config         (cfg),
      .i_write_valid    (write_valid[quadrant]),
      .i_write_codeword (write_codeword[quadrant]),
      .o_write_pointer  (write_pointer[quadrant]),
      .o_retire_pointer (retire_pointer[quadrant]),
      .o_retire_crossing(retire_crossing[quadrant]),
      .o_retire_request (retire_request[quadrant]),
      .o_retire_tag     (retire_tag[quadrant]),
      .i_retire_done    (retire_done[quadrant]),
      .i_retire_response(retire_response[quadrant]),
      .i_hold_valid     (hold_valid[quadrant]),
      .i_hold_tag       (hold_tag[quadrant]),
      .i_read_valid     (read_valid[quadrant]),
      .i_read_address   (read_address[quadrant]),
      .o_read_ready     (read_ready[quadrant]),
      .o_read_data_valid(read_data_valid[quadrant]),
      .o_read_data      (read_data[quadrant]),
      .o_drop_ranges    (drop_ranges[quadrant]),
      .o_ring_low       (ring_low[quadrant]),
      .o_count_steps    (steps_ring[quadrant])
    );
  end

  // TRIGGER MATCHER
  fv_trigger_matcher u_matcher (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_timebase       (timebase),
    .i_config         (cfg),
    .i_trigger_valid  (trigger_valid),
    .i_trigger        (trigger),
    .i_ec0            (ec0),
    .o_lookup_request (lookup_request),
    .o_lookup_tag     (lookup_tag),
    .i_lookup_done    (lookup_done),
    .i_lookup_response(lookup_response),
    .i_write_pointer  (write_pointer),
    .i_retire_pointer (retire_pointer),
    .i_retire_crossing(retire_crossing),
    .o_read_valid     (read_valid),
    .o_read_address   (read_address),
    .i_read_ready     (read_ready),
    .i_read_data_valid(read_data_valid),
    .i_read_data      (read_data),
    .i_drop_ranges    (drop_ranges),
    .i_late_valid     (late_valid),
    .i_late_tag       (late_tag),
    .i_ring_low       (ring_low),
    .o_hold_valid     (hold_valid),
    .o_hold_tag       (hold_tag),
    .o_event_valid    (event_valid),
    .o_event_word     (event_word),
    .i_event_pop      (event_pop),
    .o_head           (head),
    .i_head_pop       (head_pop),
    .o_busy           (busy),
    .o_count_steps    (steps_matcher)
  );

  // EVENT BUILDER AND FRAMER
  fv_event_builder u_builder (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_rst_tmr_n     (rst_tmr_n),
    .i_release_tmr_n (release_tmr_n),
    .i_config        (cfg),
    .i_event_valid   (event_valid),
    .i_event_word    (event_word),
    .o_event_pop     (event_pop),
    .i_head          (head),
    .o_head_pop      (head_pop),
    .i_link_reset    (link_reset),
    .o_link_word     (o_link_word),
    .o_link_valid    (o_link_valid),
    .o_count_steps   (steps_builder)
  );

  // COUNTER STEPS
  // Quadrant units step the same counters, so the steps are added and clamped to the step width.
  localparam int STEP_SOURCES = 4 + 2 * QUADRANTS;
  localparam int STEP_SUM_W = COUNT_STEP_W + $clog2(STEP_SOURCES);

  count_steps_t [STEP_SOURCES-1:0] step_sources;

  always_comb begin
    step_sources[0] = steps_timing;
    step_sources[1] = steps_column;
    step_sources[2] = steps_matcher;
    step_sources[3] = steps_builder;
    for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
      step_sources[4+quadrant] = steps_collector[quadrant];
      step_sources[4+QUADRANTS+quadrant] = steps_ring[quadrant];
    end
  end

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      logic [STEP_SUM_W-1:0] sum;
      sum = '0;
      for (int source = 0; source < STEP_SOURCES; source++) begin
        sum = sum + STEP_SUM_W'(step_sources[source][counter]);
      end
      steps_all[counter] = (sum > STEP_SUM_W'({COUNT_STEP_W{1'b1}})) ? {COUNT_STEP_W{1'b1}}
          : sum[COUNT_STEP_W-1:0];
    end
  end

  // CONFIGURATION AND STATUS
  fv_config u_config (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_rst_tmr_n  (rst_tmr_n),
    .i_timebase   (timebase),
    .i_i2c_address(i_i2c_address),
    .i_scl        (i_scl),
    .i_sda        (i_sda),
    .o_sda_oe     (o_sda_oe),
    .i_count_steps(steps_all),
    .i_lost_count (lost_count),
    .o_lost_clear (lost_clear),
    .i_busy       (busy),
    .o_config     (cfg)
  );

  assign o_busy = busy;

endmodule
