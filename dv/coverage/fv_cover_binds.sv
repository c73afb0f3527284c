// Binds the cover modules into the design.

// Every build takes the whole list. A bind whose target module is not in the build is skipped,
// so the report checks each point named here against the data.

// COUNTER STEPS
bind fv_timing fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_column_readout fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_quadrant_collector fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_ring_manager fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_trigger_matcher fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_event_builder fv_steps_cover u_steps_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_steps(o_count_steps)
);

bind fv_config fv_config_cover u_config_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_mismatch((|mismatch) || target_mismatch)
);

bind fv_status_counters fv_status_counters_cover u_status_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_set_off_orbit    (sticky_set[STICKY_OFF_ORBIT]),
    .i_set_strobe_error (sticky_set[STICKY_STROBE_ERROR]),
    .i_set_command_error(sticky_set[STICKY_COMMAND_ERROR]),
    .i_set_uncorrectable(sticky_set[STICKY_UNCORRECTABLE]),
    .i_set_mismatch     (sticky_set[STICKY_TMR_MISMATCH])
);

// TIMING
bind fv_timing fv_timing_cover u_timing_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_config       (i_config),
    .i_trigger_valid(o_trigger_valid),
    .i_trigger      (o_trigger)
);

bind fv_reset_sync fv_reset_sync_cover u_reset_sync_cover (
    .i_clk      (i_clk),
    .i_rst_tmr_n(o_rst_tmr_n)
);

bind fv_run_flag fv_run_flag_cover u_run_flag_cover (
    .i_clk   (i_clk),
    .i_run   (o_run),
    .i_copies(run_r)
);

// COLLECTOR AND RING
bind fv_quadrant_collector fv_quadrant_collector_cover u_collector_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_config     (i_config),
    .i_phase0     (i_timebase.phase0),
    .i_write_valid(o_write_valid),
    .i_column_late(|i_column_late),
    .i_late_drop  (o_count_steps[COUNT_LATE_HITS] != '0)
);

bind fv_ring_manager fv_ring_manager_cover u_ring_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_run       (run),
    .i_drop      (o_count_steps[COUNT_DROPPED_HITS] != '0),
    .i_hold_valid(i_hold_valid),
    .i_read_valid(i_read_valid),
    .i_read_ready(o_read_ready)
);

bind fv_range_table fv_range_table_cover u_range_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_ranges(o_ranges)
);

// MATCHER
bind fv_trigger_matcher fv_trigger_matcher_cover u_matcher_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_config       (i_config),
    .i_trigger_valid(i_trigger_valid)
);

bind fv_trigger_fifo fv_trigger_fifo_cover u_fifo_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_trigger_valid    (i_trigger_valid),
    .i_trigger          (i_trigger),
    .i_window_before    (i_window_before),
    .i_window_after     (i_window_after),
    .i_search_late_bound(i_search_late_bound),
    .i_occupancy        (occupancy),
    .i_busy             (o_busy),
    .i_ring_low         (i_ring_low),
    .i_sweep_expire     (sweep_write && sweep_expire),
    .i_entry_corrected  (o_entry_corrected),
    .i_head_pop         (head_pop),
    .i_head_record      (o_head_word.data.kind == ENTRY_OVERFLOW),
    .i_head_slot        (o_head_slot),
    .i_engine_pointer   (i_engine_pointer)
);

bind fv_overflow_record fv_overflow_record_cover u_record_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_place          (o_place),
    .i_count_after_ec0(o_entry.tag)
);

bind fv_quadrant_engine fv_quadrant_engine_cover u_engine_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_compare          ((control_r.state == ENGINE_COMPARE) && !entry_r.error && !expired_now
                         && !lookup_failed && !range_reversed),
    .i_range_empty(range_empty),
    .i_end_retired(end_retired),
    .i_start_on_retire(search_r.read == i_retire_pointer),
    .i_reading(control_r.state == ENGINE_READ),
    .i_expired_now(expired_now),
    .i_marker_write(marker_write),
    .i_marker_late(marker.status.late),
    .i_hit_uncorrectable(hit_uncorrectable)
);

// BUILDER
bind fv_event_reader fv_event_reader_cover u_reader_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_corrected    (o_corrected),
    .i_slot_mismatch(o_slot_mismatch)
);

bind fv_framer fv_framer_cover u_framer_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_trailer_sent  (slot_load && !i_link_reset && (control_r.state == FRAME_TRAILER_1)),
    .i_status        (trailer_1),
    .i_frame_sent    (o_frame_sent),
    .i_rate          (control_r.rate),
    .i_link_reset    (i_link_reset),
    .i_in_frame      (in_frame),
    .i_in_burst      (control_r.state == FRAME_SYNC),
    .i_between_frames(control_r.state == FRAME_IDLE)
);

// TOP LEVEL
bind fv_roc_top fv_roc_top_cover u_top_cover (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_steps_timing(steps_timing),
    .i_head_valid  (head.valid)
);
