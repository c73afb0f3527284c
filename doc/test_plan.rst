Test plan
=========

Every unit has a testbench of its own that checks it against a model of the unit, and the
top-level suite runs the whole chip against the transaction-level model. We judge how far these
tests reach in two ways. Line and branch coverage show which RTL the tests have run, and cover
points show that each mode, flag, corner case and design-review case of the specification has
actually happened in some test. ``make coverage`` measures both and fails if either falls short.

Line and branch coverage
------------------------

The simulator's line coverage is collected over every unit testbench, built and run as
``make test`` runs it, and over the default top-level suites of the readout chip and of the
cluster engine. Each run has a coverage build of its own below ``build/coverage``, so the builds
of ``make test`` are not touched. The runs are merged and measured on the RTL of the synthesis
file lists only, with a figure for each top. The readout chip's figure takes the files of
``rtl/fv_roc.f``. The cluster engine's takes the files of ``rtl/fv_cluster.f`` that the readout
chip's list does not hold, so the common units (triplicated registers, SECDED, the SRAM wrapper,
the reset synchronizer, the run flag, the CRC and the I2C target) count with the readout chip.
Testbenches, the SRAM simulation model and the PDK models do not count.

A line is covered when any statement on it has run. A branch is one arm of an ``if``,
``else if``, ``else``, ``case`` item or ``?:`` operator, and an ``if`` without an ``else`` has an
implicit empty arm that counts too. A case without a default has no arm for the fall-through.
Each arm is counted once over all instances of its module and is covered when any instance took
it.

The target is 90% for lines and for branches, for each top and for the total.

Every exclusion is a rule in ``dv/coverage/exclusions.txt`` with its reason. Only three reasons are
accepted:

* code that is unreachable by construction,
* assertion-only code, which includes everything under ```ifndef SYNTHESIS``,
* a reset value that no test can observe.

Code is not excluded because it is hard to reach. A rule that matches nothing fails the run, to
avoid rules that outlive the code they name.

Cover points
------------

Cover points are SVA ``cover property`` statements in bind modules under ``dv/coverage``. They are
compiled into the coverage builds only and are counted in the same data as the lines. A point is
named by its bind module and label, and it is hit when any instance in any run has seen it. A
point that is never hit fails ``make coverage``, and so does a point whose test is still to be
written. Its row then names the test that is missing.

The simulator skips a bind whose target module is not in a build, and the unit builds rely on
that. The report therefore takes the expected points from the bind lists
(``dv/coverage/fv_cover_binds.sv`` for the readout chip, ``dv/coverage/fv_cluster_cover_binds.sv``
for the cluster engine) and the cover modules of ``dv/coverage/cover.f``, and every
labelled ``cover property`` of a bound module must appear in the merged data. The run also fails
when a bind names a module that is not in the RTL or a cover module is never bound. A bind reads
ports of its target where it can. Internal signals are used only in units whose internals are
settled, and never in the collector, the late reporter or the range table.

Points bound into a unit are counted in its own testbench as well as in the top-level suite.
The range table point is bound into the table module, so it counts the drop table of every ring
and the late table of every quadrant in the matcher together.
Top-level tests are named as in ``dv/tb``, unit tests by their testbench and test name.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Requirement
     - Point
     - Test that reaches it
   * - Latency 16
     - ``fv_timing_cover.latency_16``
     - top-level ``header_latency``, timing testbench
   * - Latency 480
     - ``fv_timing_cover.latency_480``
     - top-level ``target`` and every test on the default setup
   * - Window before 0
     - ``fv_trigger_fifo_cover.window_before_0``
     - top-level ``burst_past_close``, matcher testbench
   * - Window before 7
     - ``fv_trigger_fifo_cover.window_before_7``
     - top-level ``tag_wrap``, ``expiry`` and ``overflow_ec0``, matcher testbench
   * - Window after 0
     - ``fv_trigger_fifo_cover.window_after_0``
     - top-level ``burst_past_close``, matcher testbench
   * - Window after 7
     - ``fv_trigger_fifo_cover.window_after_7``
     - top-level ``tag_wrap``, ``expiry`` and ``header_latency``, matcher testbench
   * - Late bound 0
     - ``fv_quadrant_collector_cover.late_bound_0``
     - top-level ``late_bound_change``, collector testbench
   * - Late bound 15
     - ``fv_quadrant_collector_cover.late_bound_15``
     - top-level ``late_bound_change`` and ``header_latency``, collector testbench
   * - Search late bound 0
     - ``fv_trigger_fifo_cover.search_late_bound_0``
     - top-level ``late_bound_change``
   * - Search late bound 15
     - ``fv_trigger_fifo_cover.search_late_bound_15``
     - top-level ``late_bound_change`` and ``header_latency``
   * - 320 Mb/s
     - ``fv_framer_cover.frame_at_320``
     - top-level ``smoke``, ``random_1pct`` and ``overflow_ec0``, builder testbench
   * - 640 Mb/s
     - ``fv_framer_cover.frame_at_640``
     - top-level ``smoke`` and ``random_2pct``, builder testbench
   * - 1,280 Mb/s
     - ``fv_framer_cover.frame_at_1280``
     - top-level ``target``, builder testbench
   * - External trigger
     - ``fv_timing_cover.source_external``
     - top-level ``smoke`` and ``target``, timing testbench
   * - Self-trigger
     - ``fv_timing_cover.source_self``
     - top-level ``self_trigger``, timing testbench
   * - Calibration trigger
     - ``fv_timing_cover.source_calibration``
     - top-level ``calibration``, timing testbench
   * - Status bit 0, overflow
     - ``fv_framer_cover.status_overflow``
     - top-level ``overflow_ec0``, builder ``overflow_records``
   * - Status bit 1, dropped
     - ``fv_framer_cover.status_dropped``
     - top-level ``ring_overflow``, builder testbench
   * - Status bit 2, late
     - ``fv_framer_cover.status_late``
     - top-level ``late_bound_change`` and ``calibration``, builder testbench
   * - Status bit 3, expired
     - ``fv_framer_cover.status_expired``
     - top-level ``expiry``, ``first_access`` and ``latency_change``, builder
       ``expired_while_sending``
   * - Status bit 4, index error
     - ``fv_framer_cover.status_index_error``
     - top-level ``index_error_lookup``, builder testbench
   * - Status bit 5, hit error
     - ``fv_framer_cover.status_hit_error``
     - top-level ``hit_double_error``, builder ``event_word_errors`` and ``held_hit_upsets``
   * - Status bit 6, link reset
     - ``fv_framer_cover.status_link_reset``
     - top-level ``link_reset``, ``ec0_link_reset`` and ``link_reset_corners``, builder
       ``link_reset_mid_frame_rate*``
   * - Status bit 7, slot mismatch
     - ``fv_framer_cover.status_slot_mismatch``
     - builder ``slot_mismatch_realign``
   * - Status bit 8, entry error
     - ``fv_framer_cover.status_entry_error``
     - builder testbench only
   * - Status bit 9, EC0 overflow
     - ``fv_framer_cover.status_ec0_overflow``
     - top-level ``overflow_ec0``, builder testbench
   * - Status bit 12, quadrant 0
     - ``fv_framer_cover.status_quadrant_0``
     - top-level ``expiry``, ``ring_overflow`` and ``late_bound_change``, builder testbench
   * - Status bit 13, quadrant 1
     - ``fv_framer_cover.status_quadrant_1``
     - top-level ``expiry``, ``ring_overflow`` and ``late_bound_change``, builder testbench
   * - Status bit 14, quadrant 2
     - ``fv_framer_cover.status_quadrant_2``
     - top-level ``expiry``, ``ring_overflow`` and ``late_bound_change``, builder testbench
   * - Status bit 15, quadrant 3
     - ``fv_framer_cover.status_quadrant_3``
     - top-level ``calibration``, ``expiry`` and ``ring_overflow``, builder testbench
   * - Counter 0, hit corrected
     - ``fv_steps_cover.hit_corrected``
     - top-level ``upsets``, matcher "single and double upsets in stored hits"
   * - Counter 1, hit uncorrectable
     - ``fv_steps_cover.hit_uncorrectable``
     - top-level ``hit_double_error``, matcher "single and double upsets in stored hits"
   * - Counter 2, index corrected
     - ``fv_steps_cover.index_corrected``
     - top-level ``upsets``, collector testbench
   * - Counter 3, index uncorrectable
     - ``fv_steps_cover.index_uncorrectable``
     - top-level ``index_error_lookup`` and ``index_error_retire``, collector testbench
   * - Counter 4, event word corrected
     - ``fv_steps_cover.event_corrected``
     - top-level ``upsets_flop_ram``, builder ``event_word_errors``
   * - Counter 5, event word uncorrectable
     - ``fv_steps_cover.event_uncorrectable``
     - builder ``event_word_errors`` and ``held_hit_upsets``
   * - Counter 6, trigger entry corrected
     - ``fv_steps_cover.entry_corrected``
     - top-level ``upsets_flop_ram``, matcher "single upset in a trigger FIFO entry"
   * - Counter 7, trigger entry uncorrectable
     - ``fv_steps_cover.entry_uncorrectable``
     - matcher double-upset cases
   * - Counter 8, command corrected
     - ``fv_steps_cover.command_corrected``
     - top-level ``command_errors`` and ``upsets``, timing testbench
   * - Counter 9, command error
     - ``fv_steps_cover.command_error``
     - top-level ``command_errors``, timing testbench
   * - Counter 10, command reserved
     - ``fv_steps_cover.command_reserved``
     - top-level ``command_errors``, timing testbench
   * - Counter 11, mismatch in timing
     - ``fv_steps_cover.mismatch_timing``
     - top-level ``upsets``, timing testbench
   * - Counter 12, mismatch in the collector
     - ``fv_steps_cover.mismatch_collector``
     - top-level ``upsets``, collector testbench
   * - Counter 13, mismatch in the ring
     - ``fv_steps_cover.mismatch_ring``
     - top-level ``upsets``, ring ``upsets``
   * - Counter 14, mismatch in the matcher
     - ``fv_steps_cover.mismatch_matcher``
     - top-level ``upsets``, matcher "upsets in triplicated state"
   * - Counter 15, mismatch in the builder
     - ``fv_steps_cover.mismatch_builder``
     - top-level ``tmr_at_use_control``, builder ``triplicated_state_upsets``
   * - Counter 16, mismatch in the configuration
     - ``fv_config_cover.mismatch_config``
     - top-level ``upsets``, I2C testbench
   * - Counter 17, BC0 off orbit
     - ``fv_steps_cover.bc0_off_orbit``
     - top-level ``bc0_off_orbit``, timing testbench
   * - Counter 18, strobe error
     - ``fv_steps_cover.strobe_error``
     - top-level ``strobe_extra``, ``strobe_late`` and ``strobe_errors_random``, timing testbench
   * - Counter 19, dropped hits
     - ``fv_steps_cover.dropped_hits``
     - top-level ``ring_overflow``, ring ``ring_full``
   * - Counter 20, late hits
     - ``fv_steps_cover.late_hits``
     - top-level ``calibration`` and ``late_bound_change``, collector testbench
   * - Counter 21, lost second hits
     - ``fv_steps_cover.lost_hits``
     - top-level ``target``, collector testbench
   * - Counter 22, ignored L1As
     - ``fv_steps_cover.ignored_l1a``
     - top-level ``self_trigger``, timing testbench
   * - Counter 23, triggers in overflow records
     - ``fv_steps_cover.overflow_triggers``
     - top-level ``overflow_ec0``, matcher "full trigger FIFO and overflow record"
   * - Counter 24, expired triggers
     - ``fv_steps_cover.expired_triggers``
     - top-level ``expiry``, matcher "expiry at age 960"
   * - Counter 25, slot mismatches
     - ``fv_steps_cover.slot_mismatch``
     - builder ``slot_mismatch_realign``
   * - Counter 26, accepted triggers
     - ``fv_steps_cover.triggers``
     - top-level ``smoke``, matcher testbench
   * - Counter 27, frames sent
     - ``fv_steps_cover.frames``
     - top-level ``smoke``, builder testbench
   * - Counter 28, EC0 overflows
     - ``fv_steps_cover.ec0_overflow``
     - top-level ``overflow_ec0``, matcher "second EC0 before the record is placed"
   * - Counter 29, link resets
     - ``fv_steps_cover.link_resets``
     - top-level ``link_reset``, builder testbench
   * - STATUS bit 0, off-orbit BC0
     - ``fv_status_counters_cover.sticky_off_orbit``
     - top-level ``bc0_off_orbit``, I2C testbench
   * - STATUS bit 1, strobe error
     - ``fv_status_counters_cover.sticky_strobe_error``
     - top-level ``strobe_extra``, ``strobe_late`` and ``strobe_errors_random``, I2C testbench
   * - STATUS bit 2, command error
     - ``fv_status_counters_cover.sticky_command_error``
     - top-level ``command_errors``, I2C testbench
   * - STATUS bit 3, uncorrectable stored word
     - ``fv_status_counters_cover.sticky_uncorrectable``
     - top-level ``hit_double_error`` and ``index_error_lookup``, I2C testbench
   * - STATUS bit 4, triplication mismatch
     - ``fv_status_counters_cover.sticky_mismatch``
     - top-level ``upsets``, I2C testbench
   * - Link reset in mid-frame
     - ``fv_framer_cover.link_reset_mid_frame``
     - top-level ``link_reset``, ``ec0_link_reset`` and ``link_reset_corners``, builder
       ``link_reset_mid_frame_rate*``
   * - Link reset between frames
     - ``fv_framer_cover.link_reset_between_frames``
     - top-level ``link_reset`` and ``link_reset_corners``, builder ``link_reset_outside_frame``
   * - Link reset during a sync burst
     - ``fv_framer_cover.link_reset_in_sync_burst``
     - top-level ``link_reset`` and ``link_reset_corners``, builder ``link_reset_burst_and_twice``
   * - Window straddling the tag wrap
     - ``fv_trigger_fifo_cover.window_across_tag_wrap``
     - top-level ``tag_wrap``, matcher "windows straddling the tag wrap"
   * - Back-to-back triggers with overlapping windows
     - ``fv_trigger_fifo_cover.back_to_back_overlap``
     - top-level ``overlap``, matcher "back-to-back triggers with overlapping windows"
   * - Ring overflow while a trigger is pending
     - ``fv_ring_manager_cover.drop_while_held``
     - top-level ``ring_overflow``, ring testbench
   * - BC0 off orbit with triggers pending
     - ``fv_roc_top_cover.off_orbit_bc0_pending``
     - top-level ``bc0_off_orbit``
   * - Double-bit error in a stored hit
     - ``fv_quadrant_engine_cover.stored_hit_double_error``
     - matcher "single and double upsets in stored hits"
   * - R1, end marker flagged late
     - ``fv_quadrant_engine_cover.marker_late``
     - top-level ``late_first_crossing``, ``late_bound_change`` and ``calibration``, matcher
       "late-loss table overlap"
   * - R2, waiting hit declared late at late bound 0
     - ``fv_quadrant_collector_cover.waiting_hit_late_at_bound_0``
     - top-level ``burst_past_close`` and ``late_bound_change``, collector bursts scenario
   * - R3, event FIFO word corrected in the builder
     - ``fv_event_reader_cover.event_word_repaired``
     - top-level ``upsets_flop_ram``, builder ``event_word_errors``
   * - R4, sweep marks an entry expired at age 960
     - ``fv_trigger_fifo_cover.sweep_expires_entry``
     - top-level ``expiry`` and ``overload``, matcher "expiry at age 960"
   * - R4, engine gives up a search at age 956
     - ``fv_quadrant_engine_cover.expiry_during_search``
     - top-level ``expiry``, ``overload`` and ``ring_overflow``, matcher "expiry during a search"
   * - R5, range end not newer than the retire pointer
     - ``fv_quadrant_engine_cover.end_retired_range``
     - top-level ``latency_change``, matcher "retired end gives an empty expired result"
   * - R6, self or calibration trigger at latency 480
     - ``fv_timing_cover.internal_trigger_latency_480``
     - top-level ``self_trigger``
   * - R7, calibration pulse above the on-time limit
     - ``fv_quadrant_collector_cover.calibration_late_hit``
     - top-level ``calibration`` and ``calibration_limit``
   * - R8, busy from ring space with fewer than 24 pending
     - ``fv_trigger_fifo_cover.busy_on_ring_space``
     - top-level ``ring_overflow``, ``l1a_burst_20`` and ``burst_absorbed``, matcher "busy from
       occupancy and ring level"
   * - R9, ring read retried behind a write to its bank
     - ``fv_ring_manager_cover.read_retried``
     - top-level ``target``, ring ``collisions``
   * - R10, trigger accepted with the search late bound above the late bound
     - ``fv_trigger_matcher_cover.search_bound_above_late_bound``
     - top-level ``late_bound_change`` and ``burst_past_close``
   * - R11, quadrant part realigned by its slot number
     - ``fv_event_reader_cover.slot_realigned``
     - builder ``slot_mismatch_realign``
   * - R12, overflow record placed with triggers after an EC0
     - ``fv_overflow_record_cover.record_across_ec0``
     - top-level ``overflow_ec0`` and ``tmr_at_use_overflow``, matcher "overflow record across EC0"
   * - S1, loss range clipped to the leaving limit
     - ``fv_range_table_cover.range_clipped``
     - top-level ``ring_overflow`` and ``expiry``, ring ``ring_full``, matcher testbench
   * - S2, one reset chain apart from the other two
     - ``fv_reset_sync_cover.chains_disagree``
     - top-level ``reset_chain_upset``, common ``tb_reset_sync``
   * - S2, one run flag copy apart from the other two
     - ``fv_run_flag_cover.copy_disagrees``
     - top-level ``run_flag_upset`` and ``reset_chain_upset``, common ``tb_reset_sync``
   * - S3, empty range starting at the retire pointer
     - ``fv_quadrant_engine_cover.empty_range_on_retire``
     - top-level ``target``, matcher "empty window behind the retire pointer"
   * - S4, trigger FIFO entry corrected by the sweep
     - ``fv_trigger_fifo_cover.entry_corrected_by_sweep``
     - top-level ``upsets_flop_ram``, matcher "single upset in a trigger FIFO entry"
   * - S5, flagged trailer followed by its CRC
     - ``fv_framer_cover.flagged_trailer_crc``
     - top-level ``late_bound_change`` and ``overflow_ec0``, builder testbench
   * - M1, record framed while an engine works on the next trigger
     - ``fv_trigger_fifo_cover.record_framed_engine_busy``
     - top-level ``overflow_ec0`` and ``tmr_at_use_overflow``, matcher "overflow record framed while
       an engine is busy"
   * - M2, hit stored in the phase-0 cycle of the index write
     - ``fv_quadrant_collector_cover.phase0_store``
     - top-level ``target``, collector testbench

Cluster engine cover points
---------------------------

The cluster engine's points are bound in ``dv/coverage/fv_cluster_cover_binds.sv``. They cover
the receiver's word and frame errors, admission and dropped runs in the event store, the
scrubber's races at the coefficient table, every state and move of a CAM bank in the bank
allocator, the look-ahead loader and evictions, the reader's frame kinds and the output
backpressure. Engine tests are named as in ``dv/cluster/tb``. Unit tests are named by their
testbench (receiver, store, corrector, clusterer) and case.

A bank move is counted when a bank leaves one state for another. The move from loading from the
tap to loading from the store has no point. It would be the reader's event taking the tap's bank,
which the design note allows for, but no input reaches it. When the reader claims an event, no
other bank is clustering and at most the tap's bank is loading, so with three banks a free, stale
or waiting bank is always found first. That code is excluded as unreachable, and so is the arm
for a claim that finds no bank at all where a rule can name it.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Requirement
     - Point
     - Test that reaches it
   * - Hit word outside a frame, a word error
     - ``fv_cluster_receiver_cover.outside_hit``
     - engine ``input_errors``, receiver "word errors outside a frame"
   * - Trailer word outside a frame, a word error
     - ``fv_cluster_receiver_cover.outside_trailer``
     - engine ``input_errors``, receiver "word errors outside a frame"
   * - Fill word outside a frame, a word error
     - ``fv_cluster_receiver_cover.outside_fill``
     - engine ``input_errors``, receiver "word errors outside a frame"
   * - Unknown word outside a frame, a word error
     - ``fv_cluster_receiver_cover.outside_unknown``
     - receiver "word errors outside a frame"
   * - Idle word skipped inside a frame
     - ``fv_cluster_receiver_cover.skipped_idle``
     - engine ``input_errors``
   * - Unknown word skipped inside a frame
     - ``fv_cluster_receiver_cover.skipped_unknown``
     - engine ``input_errors`` and ``flipped_hit_header``
   * - Header of another L1ID skipped inside a frame
     - ``fv_cluster_receiver_cover.skipped_header``
     - engine ``input_errors`` and ``flipped_hit_header``
   * - Open frame closed by a header of the next L1ID
     - ``fv_cluster_receiver_cover.closed_by_header``
     - engine ``input_errors`` and ``flipped_hit_header``
   * - Frame kept with a CRC error
     - ``fv_cluster_receiver_cover.crc_error``
     - engine ``input_errors`` and ``flipped_hit_header``
   * - Frame kept with a hit count error and a matching CRC
     - ``fv_cluster_receiver_cover.hit_count_error``
     - engine ``input_errors``
   * - Frame cut by a sync word at an item start
     - ``fv_cluster_receiver_cover.cut_at_item_start``
     - engine ``link_reset_positions`` and ``input_errors``
   * - Frame cut by sync words after the trailer, CRC not matching
     - ``fv_cluster_receiver_cover.cut_after_trailer``
     - engine ``link_reset_positions`` and ``cut_after_trailer0``
   * - Frame cut with a sync word as trailer word 1 and the CRC matching
     - ``fv_cluster_receiver_cover.cut_on_status_sync``
     - engine ``link_reset_positions`` and ``cut_after_trailer0``
   * - Frame dropped for want of words
     - ``fv_event_store_cover.dropped_for_words``
     - engine ``long_backpressure`` and ``full_store``, store testbench
   * - Frame dropped for a full event list
     - ``fv_event_store_cover.dropped_for_list``
     - engine ``long_backpressure``, store testbench
   * - Hit discarded for a full store (truncated frame)
     - ``fv_event_store_cover.hit_truncated``
     - engine ``full_store``, store testbench
   * - Stored part of a cut frame rolled back
     - ``fv_event_store_cover.cut_frame_rolled_back``
     - engine ``link_reset_positions``, ``input_errors`` and ``cut_after_trailer0``, store
       "rollback"
   * - Dropped run opened
     - ``fv_event_store_cover.run_opened``
     - engine ``long_backpressure`` and ``full_store``, store "dropped runs"
   * - Dropped event joins the waiting run
     - ``fv_event_store_cover.run_joined``
     - engine ``long_backpressure`` and ``full_store``, store "dropped runs"
   * - Dropped event joins the run after the L1ID restarted
     - ``fv_event_store_cover.run_joined_after_restart``
     - store testbench only
   * - Run overflow
     - ``fv_event_store_cover.run_overflow``
     - store testbench only
   * - Waiting run placed in the event list
     - ``fv_event_store_cover.run_placed``
     - engine ``long_backpressure`` and ``full_store``, store "dropped runs"
   * - Single error written back
     - ``fv_coefficient_table_cover.scrub_write_back``
     - engine ``coefficient_scrub`` and ``upsets``, corrector "upsets"
   * - Scrubber sent back to a word whose write-back cannot be held
     - ``fv_coefficient_table_cover.scrub_rewind``
     - corrector "scrub rewind"
   * - Write-back cancelled by a commit while its scrub read is on its way
     - ``fv_coefficient_table_cover.write_back_cancelled_in_read``
     - corrector "scrub and commit" cases
   * - Write-back cancelled by a commit while it waits for the port
     - ``fv_coefficient_table_cover.write_back_cancelled_waiting``
     - corrector "scrub and commit" cases
   * - Load and commit during the clear after reset
     - ``fv_coefficient_table_cover.request_during_clear``
     - corrector "requests during clear"
   * - Bank state free
     - ``fv_bank_allocator_cover.state_free``
     - engine ``smoke`` and ``random_cluster``
   * - Bank state loading from the tap
     - ``fv_bank_allocator_cover.state_tap_loading``
     - engine ``smoke`` and ``random_cluster``
   * - Bank state loaded from the tap
     - ``fv_bank_allocator_cover.state_tap_loaded``
     - engine ``smoke`` and ``random_cluster``
   * - Bank state loading from the store
     - ``fv_bank_allocator_cover.state_store_loading``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Bank state loaded from the store
     - ``fv_bank_allocator_cover.state_store_loaded``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Bank state clustering
     - ``fv_bank_allocator_cover.state_clustering``
     - engine ``smoke`` and ``random_cluster``
   * - Bank move from free to loading from the tap
     - ``fv_bank_allocator_cover.free_to_tap_loading``
     - engine ``smoke`` and ``random_cluster``
   * - Bank move from free to loading from the store
     - ``fv_bank_allocator_cover.free_to_store_loading``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Bank move from loading from the tap to loaded from the tap
     - ``fv_bank_allocator_cover.tap_loading_to_tap_loaded``
     - engine ``smoke`` and ``random_cluster``
   * - Bank move from loading from the tap to free
     - ``fv_bank_allocator_cover.tap_loading_to_free``
     - engine ``link_reset_positions``, ``input_errors`` and ``overfull``
   * - Bank move from loaded from the tap to clustering
     - ``fv_bank_allocator_cover.tap_loaded_to_clustering``
     - engine ``smoke`` and ``random_cluster``
   * - Bank move from loaded from the tap to free
     - ``fv_bank_allocator_cover.tap_loaded_to_free``
     - clusterer testbench
   * - Bank move from loaded from the tap to loading from the tap
     - ``fv_bank_allocator_cover.tap_loaded_to_tap_loading``
     - engine ``throughput_random``, ``long_backpressure`` and ``throughput_mixes``
   * - Bank move from loaded from the tap to loading from the store
     - ``fv_bank_allocator_cover.tap_loaded_to_store_loading``
     - engine ``long_backpressure``, clusterer testbench
   * - Bank move from loading from the store to loaded from the store
     - ``fv_bank_allocator_cover.store_loading_to_store_loaded``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Bank move from loaded from the store to clustering
     - ``fv_bank_allocator_cover.store_loaded_to_clustering``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Bank move from loaded from the store to free
     - ``fv_bank_allocator_cover.store_loaded_to_free``
     - clusterer testbench
   * - Bank move from loaded from the store to loading from the tap
     - ``fv_bank_allocator_cover.store_loaded_to_tap_loading``
     - engine ``throughput_random`` and ``long_backpressure``
   * - Bank move from loaded from the store to loading from the store
     - ``fv_bank_allocator_cover.store_loaded_to_store_loading``
     - clusterer "store-loaded bank evicted for the reader"
   * - Bank move from clustering to free
     - ``fv_bank_allocator_cover.clustering_to_free``
     - engine ``smoke`` and ``random_cluster``
   * - Look-ahead loader loads an event from the store
     - ``fv_bank_allocator_cover.ahead_load``
     - engine ``throughput_random``, ``long_backpressure`` and ``full_store``
   * - Look-ahead loader steps over an event it need not load
     - ``fv_bank_allocator_cover.ahead_skip``
     - engine ``random_cluster`` and ``random_singles``
   * - Look-ahead load cut short for the reader's event
     - ``fv_bank_allocator_cover.ahead_cut_short``
     - clusterer testbench
   * - Look-ahead loader keeps the lowest free bank while the tap wants one
     - ``fv_bank_allocator_cover.ahead_beside_tap``
     - clusterer testbench
   * - Eviction of a waiting bank by the tap
     - ``fv_bank_allocator_cover.tap_evicts_waiting_bank``
     - engine ``throughput_random``, ``long_backpressure`` and ``throughput_mixes``, clusterer
       testbench
   * - Eviction of a waiting bank for the reader's event
     - ``fv_bank_allocator_cover.reader_evicts_waiting_bank``
     - engine ``long_backpressure``, clusterer testbench
   * - Tap gives up its bank at the 129th hit
     - ``fv_bank_allocator_cover.tap_gives_up_bank``
     - engine ``overfull``, clusterer "overfull events of 129 and 200 hits"
   * - Single-hit mode
     - ``fv_cluster_reader_cover.single_hit_mode``
     - engine ``random_singles`` and ``throughput_singles_128``
   * - Event of more than 128 hits re-read as single-hit records
     - ``fv_cluster_reader_cover.overfull_as_singles``
     - engine ``overfull``, clusterer "overfull events of 129 and 200 hits"
   * - Uncorrectable hit word of a single-hit event gives no record
     - ``fv_cluster_reader_cover.single_word_uncorrectable``
     - clusterer "uncorrectable start, hit and end words"
   * - Run sent as header-only frames
     - ``fv_cluster_reader_cover.run_header_only``
     - engine ``long_backpressure`` and ``full_store``, clusterer "dropped runs with and without a
       first or second count"
   * - Header-only frames after the L1ID restart
     - ``fv_cluster_reader_cover.run_after_l1id_restart``
     - clusterer "dropped runs with and without a first or second count"
   * - Frame of a lost entry
     - ``fv_cluster_reader_cover.lost_entry_frame``
     - clusterer "uncorrectable head" and "uncorrectable heads behind a full FIFO"
   * - Reader's claim waits for its bank to load
     - ``fv_cluster_reader_cover.claim_waits_for_bank``
     - engine ``throughput_random``, ``long_backpressure`` and ``throughput_mixes``
   * - Claim-count error
     - ``fv_cluster_reader_cover.claim_count_error``
     - engine ``equal_keys`` only, a known failure
   * - Record with a hit that failed its parity check
     - ``fv_cluster_reader_cover.record_parity_error``
     - engine ``cam_parity`` and ``upsets``
   * - Output stopped while the output item FIFO is full
     - ``fv_cluster_top_cover.stall_with_full_fifo``
     - engine ``long_backpressure``, ``full_store`` and ``random_singles_plain``

Rules without a cover point
---------------------------

Some rules of the interface specification show only at the ports and registers and have no
cover point. Each row names such a rule and the top-level test that checks it, with expected
values from the register header, the specification or the transaction-level model.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Rule
     - Test
   * - Every register reads its reset value after a reset that comes with traffic running, a
       changed setup and a lowered late bound still holding the search bound
     - ``register_defaults``
   * - A field value outside its range stores the nearest limit, and bits outside the fields
       read 0
     - ``register_limits``
   * - Unlisted addresses read 0 and ignore writes, a write runs on through them, and read-only
       registers ignore writes
     - ``register_limits``
   * - The seven other pin addresses and other device addresses get no acknowledge
     - ``register_limits``
   * - Each ``CLEAR`` bit clears its own group only, and counting goes on after a clear
     - ``clear_register``
   * - A lost second hit steps both ``LOST_COUNT`` of its pixel and counter 21
     - ``clear_register``
   * - A quadrant stores at most one hit per cycle, so the rest of a long burst is lost or late
     - ``clear_register``
   * - ``o_busy`` is high with 24 or more triggers pending and low with fewer
     - ``busy_thresholds``
   * - ``o_busy`` is high while a ring has fewer free entries than ``RING_BUSY_FREE`` (1,023
       with one and two hits, 1,024 with full and empty rings), and low again once hits are
       retired after ``R``
     - ``busy_thresholds``
   * - ``STATUS`` bit 8 reads ``o_busy``
     - ``busy_thresholds``
   * - L1A + BC0 and BC0 + EC0 on and off orbit, and header BCIDs of triggers older than the orbit
     - ``command_meetings``
   * - An external L1A in the crossing of a calibration or self trigger is ignored and counted,
       and the internal trigger is accepted
     - ``command_meetings``
   * - CAL drives ``o_inject`` in the self mode, and its pulse counts towards ``SELF_THRESHOLD``
     - ``command_meetings``
   * - Masked pixels count neither towards ``SELF_THRESHOLD`` nor in frames, at thresholds 1, 8
       and 256
     - ``self_threshold_mask``
   * - A ``LINK_RATE`` write takes effect between frames
     - ``writes_during_frames``
   * - A ``WINDOW`` write leaves pending triggers with the window of their acceptance
     - ``writes_during_frames``
   * - Reset during an I2C write or read leaves every register at its default, and the target
       answers the next transfer
     - ``reset_during_i2c``
   * - Counters saturate at 0xFFFF, and neither a write to a counter nor a ``CLEAR`` of the
       lost-hit counters touches a stepping counter
     - ``counter_saturation``
   * - The L1ID wraps modulo 4,096, with EC0 just after the wrap and together with BC0, and the
       BCID runs through the longest orbit with L1As in its last and first crossing
     - ``wrap_points``
   * - Counter 27 counts every frame sent
     - ``wrap_points``
   * - A fifth waiting CAL, the second of two calibration L1As due in one crossing and a
       calibration L1A due after the source has left the calibration mode are each ignored and
       counted
     - ``calibration_queue``
   * - The two bytes of a register read belong to one value, taken when the high byte is sent
     - ``read_capture``
   * - A calibration trigger keeps the ``LATENCY`` read with its CAL across a write that lowers
       it
     - ``calibration_latency``
   * - A calibration trigger accepted after a ``WINDOW`` write takes the new window
     - ``calibration_window``
   * - Triggers pending across a write that lowers ``LATENCY`` keep ``T`` and their data
     - ``latency_write_pending``
   * - A link reset in the sync burst, in the resent frame or just after it is followed by the
       resent frame, cut and resent again where needed
     - ``link_reset_resent``
   * - The BCID wraps after the ``ORBIT_LENGTH`` written last, raised or lowered above the current
       BCID, and off-orbit BC0s are judged on that length
     - ``orbit_length_write``
   * - A strobe error lengthens its crossing, whose hits are those presented in the predicted
       phase-0 cycle, and each window holds them with no flag. A strobe in a predicted phase-1
       cycle comes with inputs that are ignored, and counter 18 and ``STATUS`` bit 1 count every
       unexpected and missing strobe
     - ``strobe_extra``, ``strobe_late`` and ``strobe_errors_random``
   * - A one-cycle low pulse on ``i_rst_n`` in mid-frame gives one cycle of internal reset with
       the outputs of reset and no assertion, the target takes a write that starts in the first
       cycle after it, and the link and the frames start again as after any reset
     - ``reset_pulse_320`` and ``reset_pulse_1280``
   * - A window whose first crossing was older than the retention at acceptance is flagged
       expired in every quadrant, also where its hits were lost late and nothing of it is stored,
       under directed and random ``LATENCY`` writes with external and calibration triggers
     - ``retired_window_lost_hits`` and ``retired_window_random``
   * - A trigger keeps its window from its acceptance across a write that lowers ``LATENCY`` one
       to ten cycles after the accepting strobe
     - ``latency_decrease_pending``
   * - A window that starts at crossing 0 or earlier after reset is flagged expired in every
       quadrant, and the windows from crossing 1 on are complete and clean
     - ``window_before_reset``

Results
-------

``make coverage`` writes its report to ``build/coverage/report.txt``, with one row for each top
and one for the total. The last run gave the following figures.

=================  ======================  ======================  ========
Quantity           Readout chip            Cluster engine          Target
=================  ======================  ======================  ========
lines              99.93% (1,368/1,369)    99.86% (1,386/1,388)    90%
branches           99.82% (560/561)        99.01% (500/505)        90%
cover points hit   94 of 94                64 of 64                all
=================  ======================  ======================  ========

The figures are those of ``.ci/run`` in a clean clone, where ``make coverage`` took the data that
``make test`` had left and only merged it. All 18 runs passed, that is the sixteen unit
testbenches, the readout chip's default top-level suite of 65 tests (one of them a known failure,
``target_busy_seed20``) and the engine's default suite of 49 tests. The holes of both tops are
listed in the known issues.

The saturation of the count spreader's backlog is reached only by its own testbench
(``tb_count_spreader``). Verilator 5.052 places the counter of an arm after its statements, so an
arm whose only statement is ``return`` reads 0 whether it runs or not. Functions with several arms
therefore assign a result in each arm and return it once.

Cluster engine
--------------

The cluster engine's top-level suite (``dv/cluster/tb``) checks every output frame against the
engine's transaction-level model, and after the traffic has drained it checks ``STATUS`` and the
sixteen counters against the model as well. Where the model cannot know a figure (a flipped word,
an event lost to a full store), the test states the figure from the specification. The table
names the test that drives each state of the design note's CAM banks and each race of the
specification and checks its outcome.

The tests that need waiting events hold ``i_ready`` low behind an event of 120 isolated hits,
whose records fill the record FIFO, so that later events wait in the store and the banks.
``bank_states`` also compares the CAM entries before and after each waiting event, through the
test access, to show that the bank rules were reached. Two of five events take a bank when no
waiting bank holds 16 hits or fewer, and every event takes one, the later ones by eviction, when
the waiting banks are small. ``scrub_commit_race`` first times the scrubber's visits of a pixel
through the coefficient table's test access. It then aims commits before the scrubber's read,
between the read and the write-back, and after the write-back, and it fails unless at least one
commit lands between read and write-back.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - State or race
     - Test
   * - A bank clustering while later events wait in the others, events without a bank loaded
       from the store by the look-ahead loader, and eviction of the waiting bank with the fewest
       hits by a newer event
     - ``bank_states``
   * - An event of more than 128 hits sent as single-hit records with the overfull flag, in both
       modes and behind waiting events
     - ``overfull``, ``bank_states``
   * - Single-hit mode, and ``MODE`` and ``TIME_CUT`` changed between frames
     - ``random_singles``, ``throughput_singles_128``, ``mode_changes``
   * - ``MODE`` and ``TIME_CUT`` changed while earlier events wait, each keeping the settings of
       its header
     - ``settings_while_waiting``
   * - A frame cut by a link reset after every number of its words and resent, with the engine
       idle
     - ``link_reset_positions``, ``cut_after_trailer0``
   * - Cuts at twelve positions, each with its resend, while earlier events wait in the store
       and the banks
     - ``cut_while_waiting``
   * - A full store under a stopped output, with truncated events and dropped runs sent as
       header-only frames with the dropped flag
     - ``full_store``, ``long_backpressure``
   * - Run overflow from an L1ID gap, also in the count after an EC0, with counter 13 and the
       dropped flag on the next stored event
     - ``dropped_run_overflow``
   * - A run of 4,095 consecutive L1IDs through the wrap, after which every event is lost while
       the run waits
     - ``dropped_run_limit``
   * - CRC and hit-count mismatch, a header and a sync word inside a frame, hit and trailer words
       outside a frame, unknown words, and idle or unknown words at an item start
     - ``input_errors``, ``flipped_hit_header``, ``registers``
   * - A frame of 4,096 hits whose trailer counts 4,095 and whose CRC matches, kept with the
       input-error flag (fails at present, listed in the known failures)
     - ``hit_count_4096``
   * - Words while the receiver is disarmed, a header of L1ID 0 inside a frame (also after L1ID
       4,095), an unknown word at the first item start, and idle and sync words after a fill word
     - ``receiver_kinds``
   * - A single-bit coefficient error written back by the scrubber
     - ``coefficient_scrub``
   * - A commit between the scrubber's read and its write-back cancels the write-back
     - ``scrub_commit_race``
   * - A CAM parity error
     - ``cam_parity``
   * - A claim-count error from a CAM entry moved onto a neighbour's pixel by an even number of
       flips, with status bit 15 and counter 15
     - ``claim_count_flip``
   * - ``i_ready`` low at random and in long stretches
     - ``random_plain``, ``random_singles_plain``, ``long_backpressure``
   * - The record FIFO full with ``i_ready`` at random and in a long stop
     - ``fifo_full_ready``
