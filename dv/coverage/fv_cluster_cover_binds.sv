// Binds the cluster engine's cover modules into its design.

// RECEIVER
bind fv_cluster_receiver fv_cluster_receiver_cover u_receiver_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_outside(control_r.word_valid && (control_r.state == FRAME_OUTSIDE)),
    .i_item_start  (control_r.word_valid && (control_r.state == FRAME_INSIDE)
                    && (control_r.position == POSITION_START)),
    .i_deciding    (control_r.word_valid && (control_r.state == FRAME_INSIDE)
                    && (control_r.position == POSITION_DECIDE)),
    .i_armed(control_r.armed),
    .i_idle(word_class == CLASS_IDLE),
    .i_sync(word_class == CLASS_SYNC),
    .i_fill(word_class == CLASS_FILL),
    .i_header(word_class == CLASS_HEADER),
    .i_hit(word_class == CLASS_HIT),
    .i_trailer(word_class == CLASS_TRAILER),
    .i_unknown(word_class == CLASS_UNKNOWN),
    .i_l1id_follows(l1id_follows),
    .i_cut(frame_cut),
    .i_crc_match(crc_match_r),
    .i_count_match(count_match),
    .i_status_sync(status_sync_r)
);

// COEFFICIENT TABLE
bind fv_coefficient_table fv_coefficient_table_cover u_table_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_repair(grant_repair),
    .i_repair_rewind(rewind),
    .i_cancel_reading  (scrub_answer && answer_corrected_r && (answer_overwritten
                        || (grant_commit && (control_r.commit_address == answer_address)))),
    .i_cancel_waiting  (control_r.repair_pending && !grant_repair && grant_commit
                        && (control_r.commit_address == control_r.repair_address)),
    .i_request_clearing(clearing && (i_request.commit || i_request.load))
);

// EVENT STORE
bind fv_event_store fv_event_store_cover u_store_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (start),
    .i_word_room (word_room),
    .i_list_room (list_room),
    .i_cut_hit   (cut_hit),
    .i_rollback  (rollback),
    .i_run_start (drop_end && !run_waiting),
    .i_run_join  (drop_end && u_run.join_first),
    .i_run_second(drop_end && u_run.join_second),
    .i_run_lost  (run_lost),
    .i_run_placed(place_run)
);

// CLUSTERER
bind fv_bank_allocator fv_bank_allocator_cover u_allocator_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_state({bank_r[2].state, bank_r[1].state, bank_r[0].state}),
    .i_state_next({bank_nxt[2].state, bank_nxt[1].state, bank_nxt[0].state}),
    .i_ahead_load(!demand && !fetch.busy && !flush && scan_ready && !scan_skip && fetch_pick.valid),
    .i_ahead_skip(scan_step && scan_skip),
    .i_ahead_cut(abort),
    .i_ahead_beside_tap((ahead_reserved != '0) && i_tap_valid && (i_tap_kind == ITEM_HIT)
                        && tap.open && tap.cluster && (tap.hits == '0) && !tap.has_bank),
    .i_tap_evict       (i_tap_valid && (i_tap_kind == ITEM_HIT) && tap.open && tap.cluster
                        && (tap.hits == '0) && !tap.has_bank && !tap_pick.valid
                        && tap_victim.valid),
    .i_reader_evict(demand && !fetch.busy && !fetch_pick.valid && fetch_victim.valid),
    .i_tap_gives_up    (i_tap_valid && (i_tap_kind == ITEM_HIT) && tap.open && tap.cluster
                        && (tap.hits == CAM_COUNT_W'(CAM_ENTRIES)) && tap.has_bank)
);

bind fv_cluster_reader fv_cluster_reader_cover u_reader_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_single(o_push && (frame_r.state == FRAME_SINGLES)),
    .i_overfull(job.overfull),
    .i_single_dropped((frame_r.state == FRAME_SINGLES) && i_push_ready && response_valid
                      && response.uncorrectable),
    .i_run_frame(o_push && (frame_r.state == FRAME_RUN_HEADER)),
    .i_run_second(frame_r.second_part),
    .i_lost_frame(o_push && (frame_r.state == FRAME_LOST_HEADER)),
    .i_claim_wait(frame_r.state == FRAME_CLAIM),
    .i_claim_error(o_count_claim_error),
    .i_parity_error(o_count_cam_parity != '0)
);

// TOP LEVEL
bind fv_cluster_top fv_cluster_top_cover u_top_cover (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_stalled  (o_valid && !i_ready),
    .i_fifo_full(u_clusterer.fifo_full)
);
