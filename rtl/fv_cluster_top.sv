// Top level of the cluster engine.
module fv_cluster_top
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [LINK_W-1:0] i_link_word,
    input  logic              i_link_valid,
    output logic [LINK_W-1:0] o_word,
    output logic              o_valid,
    input  logic              i_ready,
    input  logic [       2:0] i_i2c_address,
    input  logic              i_scl,
    input  logic              i_sda,
    output logic              o_sda_oe
);

  // RESET AND RUN FLAGS
  logic                  rst_n;
  logic [TMR_COPIES-1:0] rst_tmr_n;
  logic [TMR_COPIES-1:0] release_tmr_n;
  logic                  receiver_run;
  logic                  framer_run;

  fv_reset_sync u_reset_sync (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_rst_n        (rst_n),
      .o_rst_tmr_n    (rst_tmr_n),
      .o_release_tmr_n(release_tmr_n)
  );

  fv_run_flag u_receiver_run (
      .i_clk          (i_clk),
      .i_release_tmr_n(release_tmr_n),
      .o_run          (receiver_run)
  );

  fv_run_flag u_framer_run (
      .i_clk          (i_clk),
      .i_release_tmr_n(release_tmr_n),
      .o_run          (framer_run)
  );

  // CONFIGURATION
  cluster_config_t                                   cfg;
  coef_request_t                                     coef_request;
  coef_response_t                                    coef_response;

  // RECEIVER TO CORRECTOR
  logic                                              raw_item_valid;
  raw_item_t                                         raw_item;

  // CORRECTOR AND COEFFICIENT TABLE
  logic                                              coef_read;
  logic                           [ COEF_ADDR_W-1:0] coef_read_address;
  logic                           [ COEF_DATA_W-1:0] coef_data;
  logic                                              coef_error;

  // CORRECTOR TO STORE
  logic                                              item_valid;
  item_t                                             item;

  // STORE TO CLUSTERER
  logic                                              tap_valid;
  item_kind_e                                        tap_kind;
  fv_cluster_pkg::corrected_hit_t                    tap_hit;
  settings_t                                         tap_settings;
  logic                                              store_read_valid;
  logic                           [STORE_ADDR_W-1:0] store_read_address;
  logic                                              store_read_ready;
  logic                                              store_response_valid;
  store_response_t                                   store_response;
  logic                                              head_valid;
  boundary_head_t                                    head;
  logic                                              head_pop;
  logic                                              release_event;
  logic                           [ STORE_PTR_W-1:0] release_words;
  logic                                              reader_idle;
  logic                           [ STORE_PTR_W-1:0] store_level;

  // CLUSTERER TO FRAMER
  logic                                              out_item_valid;
  out_item_t                                         out_item;
  logic                                              out_item_ready;

  // COUNTER STEPS AND MISMATCHES
  logic                                              count_frames_in;
  logic                                              count_frames_out;
  logic                                              count_input_error;
  logic                                              count_discarded;
  logic                                              count_word_error;
  logic                                              count_dropped;
  logic                                              count_truncated;
  logic                                              count_overfull;
  logic                                              count_cal_fallback;
  logic                                              count_coef_single;
  logic                                              count_coef_double;
  logic                           [COUNT_STEP_W-1:0] count_cam_parity;
  logic                                              count_run_overflow;
  logic                                              count_store_error;
  logic                                              count_claim_error;

  logic                                              receiver_mismatch;
  logic                                              corrector_mismatch;
  logic                                              table_mismatch;
  logic                                              store_mismatch;
  logic                                              clusterer_mismatch;
  logic                                              framer_mismatch;
  logic                                              config_mismatch;

  // RECEIVER
  fv_cluster_receiver u_receiver (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rst_tmr_n        (rst_tmr_n),
      .i_run              (receiver_run),
      .i_link_word        (i_link_word),
      .i_link_valid       (i_link_valid),
      .i_settings         (cfg.settings),
      .o_item_valid       (raw_item_valid),
      .o_item             (raw_item),
      .o_count_frames_in  (count_frames_in),
      .o_count_input_error(count_input_error),
      .o_count_discarded  (count_discarded),
      .o_count_word_error (count_word_error),
      .o_mismatch         (receiver_mismatch)
  );

  // TIME-WALK CORRECTION
  fv_walk_corrector u_corrector (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_rst_tmr_n   (rst_tmr_n),
      .i_item_valid  (raw_item_valid),
      .i_item        (raw_item),
      .i_config      (cfg),
      .o_coef_read   (coef_read),
      .o_coef_address(coef_read_address),
      .i_coef_data   (coef_data),
      .i_coef_error  (coef_error),
      .o_item_valid  (item_valid),
      .o_item        (item),
      .o_mismatch    (corrector_mismatch)
  );

  fv_coefficient_table u_coefficient_table (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_rst_tmr_n   (rst_tmr_n),
      .i_read        (coef_read),
      .i_read_address(coef_read_address),
      .o_read_data   (coef_data),
      .o_read_error  (coef_error),
      .i_request     (coef_request),
      .o_response    (coef_response),
      .o_count_single(count_coef_single),
      .o_count_double(count_coef_double),
      .o_mismatch    (table_mismatch)
  );

  // EVENT STORE
  fv_event_store u_store (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_rst_tmr_n         (rst_tmr_n),
      .i_item_valid        (item_valid),
      .i_item              (item),
      .o_tap_valid         (tap_valid),
      .o_tap_kind          (tap_kind),
      .o_tap_hit           (tap_hit),
      .o_tap_settings      (tap_settings),
      .i_read_valid        (store_read_valid),
      .i_read_address      (store_read_address),
      .o_read_ready        (store_read_ready),
      .o_response_valid    (store_response_valid),
      .o_response          (store_response),
      .o_head_valid        (head_valid),
      .o_head              (head),
      .i_head_pop          (head_pop),
      .i_release           (release_event),
      .i_release_words     (release_words),
      .i_reader_idle       (reader_idle),
      .o_level             (store_level),
      .o_count_dropped     (count_dropped),
      .o_count_truncated   (count_truncated),
      .o_count_run_overflow(count_run_overflow),
      .o_count_store_error (count_store_error),
      .o_count_cal_fallback(count_cal_fallback),
      .o_mismatch          (store_mismatch)
  );

  // CLUSTERER
  fv_clusterer u_clusterer (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rst_tmr_n        (rst_tmr_n),
      .i_tap_valid        (tap_valid),
      .i_tap_kind         (tap_kind),
      .i_tap_hit          (tap_hit),
      .i_tap_settings     (tap_settings),
      .o_read_valid       (store_read_valid),
      .o_read_address     (store_read_address),
      .i_read_ready       (store_read_ready),
      .i_response_valid   (store_response_valid),
      .i_response         (store_response),
      .i_head_valid       (head_valid),
      .i_head             (head),
      .o_head_pop         (head_pop),
      .o_release          (release_event),
      .o_release_words    (release_words),
      .o_idle             (reader_idle),
      .o_out_valid        (out_item_valid),
      .o_out_item         (out_item),
      .i_out_ready        (out_item_ready),
      .o_count_overfull   (count_overfull),
      .o_count_cam_parity (count_cam_parity),
      .o_count_claim_error(count_claim_error),
      .o_mismatch         (clusterer_mismatch)
  );

  // FRAMER
  fv_cluster_framer u_framer (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_rst_tmr_n       (rst_tmr_n),
      .i_run             (framer_run),
      .i_item_valid      (out_item_valid),
      .i_item            (out_item),
      .o_item_ready      (out_item_ready),
      .o_word            (o_word),
      .o_valid           (o_valid),
      .i_ready           (i_ready),
      .o_count_frames_out(count_frames_out),
      .o_mismatch        (framer_mismatch)
  );

  // COUNTER STEPS
  logic [CLUSTER_COUNTERS-1:0][COUNT_STEP_W-1:0] count_steps;
  logic                                          any_mismatch;

  assign any_mismatch = |{
          receiver_mismatch,
          corrector_mismatch,
          table_mismatch,
          store_mismatch,
          clusterer_mismatch,
          framer_mismatch,
          config_mismatch
      };

  always_comb begin
    count_steps = '0;
    count_steps[COUNT_FRAMES_IN] = COUNT_STEP_W'(count_frames_in);
    count_steps[COUNT_FRAMES_OUT] = COUNT_STEP_W'(count_frames_out);
    count_steps[COUNT_INPUT_ERRORS] = COUNT_STEP_W'(count_input_error);
    count_steps[COUNT_DISCARDED] = COUNT_STEP_W'(count_discarded);
    count_steps[COUNT_WORD_ERRORS] = COUNT_STEP_W'(count_word_error);
    count_steps[COUNT_DROPPED] = COUNT_STEP_W'(count_dropped);
    count_steps[COUNT_TRUNCATED] = COUNT_STEP_W'(count_truncated);
    count_steps[COUNT_OVERFULL] = COUNT_STEP_W'(count_overfull);
    count_steps[COUNT_CAL_FALLBACKS] = COUNT_STEP_W'(count_cal_fallback);
    count_steps[COUNT_COEF_SINGLE] = COUNT_STEP_W'(count_coef_single);
    count_steps[COUNT_COEF_DOUBLE] = COUNT_STEP_W'(count_coef_double);
    count_steps[COUNT_CAM_PARITY] = count_cam_parity;
    count_steps[COUNT_TMR_MISMATCH] = COUNT_STEP_W'(any_mismatch);
    count_steps[COUNT_RUN_OVERFLOWS] = COUNT_STEP_W'(count_run_overflow);
    count_steps[COUNT_STORE_ERRORS] = COUNT_STEP_W'(count_store_error);
    count_steps[COUNT_CLAIM_ERRORS] = COUNT_STEP_W'(count_claim_error);
  end

  // CONFIGURATION AND STATUS
  fv_cluster_config u_config (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_rst_tmr_n    (rst_tmr_n),
      .i_i2c_address  (i_i2c_address),
      .i_scl          (i_scl),
      .i_sda          (i_sda),
      .o_sda_oe       (o_sda_oe),
      .o_config       (cfg),
      .o_coef_request (coef_request),
      .i_coef_response(coef_response),
      .i_store_level  (store_level),
      .i_count_steps  (count_steps),
      .o_mismatch     (config_mismatch)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_output_quiet_in_reset :
  assert property (@(posedge i_clk) !rst_n |-> !o_valid);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid && !i_ready |=> o_valid && $stable(
      o_word
  ));

  a_no_drive_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> !o_sda_oe);
`endif

endmodule
