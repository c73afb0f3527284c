// Trigger matcher: trigger FIFO, four quadrant search engines and late-loss tables.
module fv_trigger_matcher
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic            [TMR_COPIES-1:0]                  i_rst_tmr_n,
    input  logic            [TMR_COPIES-1:0]                  i_release_tmr_n,
    input  timebase_t                                         i_timebase,
    // Only the window settings and the search late bound are captured here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                                           i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              i_accepted,
    input  logic            [     TAG_W-1:0]                  i_accepted_tag,
    input  logic                                              i_trigger_valid,
    input  trigger_t                                          i_trigger,
    input  logic                                              i_ec0,
    // index lookups
    output logic            [ QUADRANTS-1:0]                  o_lookup_request,
    output logic            [ QUADRANTS-1:0][      TAG_W-1:0] o_lookup_tag,
    input  logic            [ QUADRANTS-1:0]                  i_lookup_done,
    input  index_response_t [ QUADRANTS-1:0]                  i_lookup_response,
    // ring state and reads
    input  logic            [ QUADRANTS-1:0][ RING_PTR_W-1:0] i_write_pointer,
    input  logic            [ QUADRANTS-1:0][ RING_PTR_W-1:0] i_retire_pointer,
    input  logic            [ QUADRANTS-1:0][      TAG_W-1:0] i_retire_crossing,
    output logic            [ QUADRANTS-1:0]                  o_read_valid,
    output logic            [ QUADRANTS-1:0][RING_ADDR_W-1:0] o_read_address,
    input  logic            [ QUADRANTS-1:0]                  i_read_ready,
    input  logic            [ QUADRANTS-1:0]                  i_read_data_valid,
    input  hit_codeword_t   [ QUADRANTS-1:0]                  i_read_data,
    input  loss_range_t     [ QUADRANTS-1:0][LOSS_RANGES-1:0] i_drop_ranges,
    input  logic            [ QUADRANTS-1:0]                  i_late_valid,
    input  logic            [ QUADRANTS-1:0][      TAG_W-1:0] i_late_tag,
    input  logic            [ QUADRANTS-1:0]                  i_ring_low,
    output logic            [ QUADRANTS-1:0]                  o_hold_valid,
    output logic            [ QUADRANTS-1:0][      TAG_W-1:0] o_hold_tag,
    output logic                                              o_guard_valid,
    output logic            [     TAG_W-1:0]                  o_guard_tag,
    // event FIFO writes
    output logic            [ QUADRANTS-1:0]                  o_event_valid,
    output event_word_t     [ QUADRANTS-1:0]                  o_event_word,
    input  logic            [ QUADRANTS-1:0]                  i_event_pop,
    // trigger FIFO head
    output trigger_head_t                                     o_head,
    input  logic                                              i_head_pop,
    output logic                                              o_busy,
    output count_steps_t                                      o_count_steps
);

  localparam logic [TAG_W-1:0] EXPIRY = TAG_W'(EXPIRY_AGE);
  localparam logic [2:0] ACCEPT_WAIT = 3'd4;  // cycles from the acceptance pulse to the FIFO write

  // OUT OF RESET
  logic run;

  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  // TRIGGER FIFO
  logic          [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] engine_pointer;
  trigger_word_t [ENGINE_READERS-1:0]                    engine_word;
  logic                                                  head_pop;
  logic                                                  head_pop_uncorrectable;
  logic                                                  head_valid;
  logic          [TRIGGER_SLOT_W-1:0]                    head_slot;
  trigger_word_t                                         head_word;
  logic          [ TRIGGER_PTR_W-1:0]                    fifo_write_pointer;
  logic                                                  entry_write;
  logic          [TRIGGER_SLOT_W-1:0]                    entry_slot;
  logic                                                  overflow_trigger;
  logic                                                  ec0_overflow;
  logic                                                  entry_corrected;
  logic          [               1:0]                    entry_uncorrectable;
  logic                                                  fifo_mismatch;

  fv_trigger_fifo u_fifo (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rst_tmr_n          (i_rst_tmr_n),
      .i_run                (run),
      .i_tag                (i_timebase.tag),
      .i_window_before      (i_config.window_before),
      .i_window_after       (i_config.window_after),
      .i_search_late_bound  (i_config.search_late_bound),
      .i_trigger_valid      (i_trigger_valid),
      .i_trigger            (i_trigger),
      .i_ec0                (i_ec0),
      .i_engine_pointer     (engine_pointer),
      .o_engine_word        (engine_word),
      .i_head_pop           (head_pop),
      .i_pop_uncorrectable  (head_pop_uncorrectable),
      .o_head_valid         (head_valid),
      .o_head_slot          (head_slot),
      .o_head_word          (head_word),
      .o_write_pointer      (fifo_write_pointer),
      .i_ring_low           (i_ring_low),
      .o_busy               (o_busy),
      .o_entry_write        (entry_write),
      .o_entry_slot         (entry_slot),
      .o_overflow_trigger   (overflow_trigger),
      .o_ec0_overflow       (ec0_overflow),
      .o_entry_corrected    (entry_corrected),
      .o_entry_uncorrectable(entry_uncorrectable),
      .o_mismatch           (fifo_mismatch)
  );

  // HEAD
  logic head_pop_expired;

  fv_trigger_head u_head (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (run),
      .i_timebase         (i_timebase),
      .i_valid            (head_valid),
      .i_slot             (head_slot),
      .i_word             (head_word),
      .o_head             (o_head),
      .i_head_pop         (i_head_pop),
      .o_pop              (head_pop),
      .o_pop_expired      (head_pop_expired),
      .o_pop_uncorrectable(head_pop_uncorrectable)
  );

  // ACCEPTANCE GUARD
  // The engines hold triggers in FIFO order, so a held trigger covers every later one whose T is
  // no older. A trigger older than the newest T accepted before it, as after a LATENCY or source
  // change, is held here instead until every engine has passed its entry. Such triggers form two
  // generations, so that a closed one can leave while the open one takes new triggers.
  logic    [              2:0] accept_wait_r;
  logic    [              2:0] accept_wait_nxt;
  newest_t                     newest_r;
  newest_t                     newest_nxt;
  guard_t                      guard_r;
  guard_t                      guard_nxt;
  logic    [              2:0] guard_mismatch;
  logic                        accept;
  logic                        accepting;
  logic                        inverted;
  logic    [        TAG_W-1:0] accept_hold;
  logic    [        TAG_W-1:0] accept_age;
  logic    [        TAG_W-1:0] trigger_age;
  logic    [        TAG_W-1:0] newest_age;
  logic    [        TAG_W-1:0] open_age;
  logic    [        TAG_W-1:0] guard_age;
  logic                        open_older;
  logic                        guard_older;
  logic    [TRIGGER_PTR_W-1:0] boundary_lag;
  logic                        engines_passed;
  logic                        close;
  logic                        leave;

  fv_tmr_reg #(
      .WIDTH(3)
  ) u_accept_wait (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (accept_wait_nxt),
      .o_q       (accept_wait_r),
      .o_mismatch(guard_mismatch[0])
  );

  fv_tmr_reg #(
      .WIDTH($bits(newest_t))
  ) u_newest (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (newest_nxt),
      .o_q       (newest_r),
      .o_mismatch(guard_mismatch[1])
  );

  fv_tmr_reg #(
      .WIDTH($bits(guard_t))
  ) u_guard (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (guard_nxt),
      .o_q       (guard_r),
      .o_mismatch(guard_mismatch[2])
  );

  assign accept = run && i_accepted;
  assign accepting = accept || (accept_wait_r != '0);
  assign accept_wait_nxt = accept ? ACCEPT_WAIT : accept_wait_r - 3'(accept_wait_r != '0);

  // newest T accepted
  assign trigger_age = tag_age(i_timebase.tag, i_accepted_tag);
  assign newest_age = tag_age(i_timebase.tag, newest_r.tag);
  assign inverted = accept && newest_r.valid && (trigger_age > newest_age);

  always_comb begin
    newest_nxt = newest_r;
    if (newest_r.valid && (newest_age > EXPIRY)) begin
      newest_nxt.tag = i_timebase.tag - EXPIRY;
    end
    if (accept && !inverted) begin
      newest_nxt = '{valid: 1'b1, tag: i_accepted_tag};
    end
  end

  // guard
  assign accept_hold = hold_crossing(i_accepted_tag);
  assign accept_age = tag_age(i_timebase.tag, accept_hold);
  assign open_age = tag_age(i_timebase.tag, guard_r.open_tag);
  assign guard_age = tag_age(i_timebase.tag, guard_r.tag);
  assign open_older = guard_r.open_valid && (open_age >= accept_age);
  assign guard_older = guard_r.valid && (guard_age >= accept_age);
  assign boundary_lag = fifo_write_pointer - guard_r.boundary;

  // An engine has reached the boundary when it lags the write pointer by no more than it does.
  always_comb begin
    engines_passed = 1'b1;
    for (int q = 0; q < QUADRANTS; q++) begin
      engines_passed &= TRIGGER_PTR_W'(fifo_write_pointer - engine_pointer[q]) <= boundary_lag;
    end
  end

  assign close = !guard_r.closed && guard_r.open_valid;
  assign leave = guard_r.closed && (guard_r.settle == '0) && engines_passed;

  always_comb begin
    guard_nxt = guard_r;

    // A guard past the expiry age moves on with the crossing at that age, as the holds do.
    if (guard_r.open_valid && (open_age > EXPIRY)) begin
      guard_nxt.open_tag = i_timebase.tag - EXPIRY;
    end
    if (guard_r.valid && (guard_age > EXPIRY)) begin
      guard_nxt.tag = i_timebase.tag - EXPIRY;
    end

    // The boundary follows the write pointer until the entry of the last trigger accepted
    // before the close has been written.
    if (guard_r.settle != '0) begin
      guard_nxt.settle   = guard_r.settle - 2'd1;
      guard_nxt.boundary = fifo_write_pointer + TRIGGER_PTR_W'(entry_write);
    end

    // generations
    if (close) begin
      guard_nxt.open_valid = 1'b0;
      guard_nxt.closed = 1'b1;
      guard_nxt.settle = GUARD_SETTLE;
    end else if (leave) begin
      guard_nxt.closed = 1'b0;
      guard_nxt.valid = guard_r.open_valid;
      guard_nxt.tag = guard_nxt.open_tag;
    end

    // inverted trigger
    if (inverted && (close || !open_older)) begin
      guard_nxt.open_valid = 1'b1;
      guard_nxt.open_tag   = accept_hold;
    end
    if (inverted && (leave ? !open_older : !guard_older)) begin
      guard_nxt.valid = 1'b1;
      guard_nxt.tag   = accept_hold;
    end
  end

  assign o_guard_valid = guard_r.valid;
  assign o_guard_tag   = guard_r.tag;

  // QUADRANTS
  loss_range_t [QUADRANTS-1:0][   LOSS_RANGES-1:0] late_ranges;
  logic        [QUADRANTS-1:0]                     table_mismatch;
  logic        [QUADRANTS-1:0]                     engine_mismatch;
  logic        [QUADRANTS-1:0]                     marker_expired;
  logic        [QUADRANTS-1:0][TRIGGER_SLOT_W-1:0] marker_slot;
  logic        [QUADRANTS-1:0]                     hit_corrected;
  logic        [QUADRANTS-1:0]                     hit_uncorrectable;

  for (genvar q = 0; q < QUADRANTS; q++) begin : g_quadrant
    // LATE TAG INPUT
    // The collector forms its late tag in the same cycle, so it is registered before the table.
    logic             late_valid_r;
    logic [TAG_W-1:0] late_tag_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        late_valid_r <= 1'b0;
      end else begin
        late_valid_r <= i_late_valid[q];
      end
    end

    always_ff @(posedge i_clk) begin
      late_tag_r <= i_late_tag[q];
    end

    fv_range_table u_late_table (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_rst_tmr_n      (i_rst_tmr_n),
        .i_tag            (i_timebase.tag),
        .i_retire_crossing(i_retire_crossing[q]),
        .i_apply          (i_timebase.phase0),
        .i_loss_valid     (late_valid_r),
        .i_loss_tag       (late_tag_r),
        .o_ranges         (late_ranges[q]),
        .o_mismatch       (table_mismatch[q])
    );

    fv_quadrant_engine u_engine (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_rst_tmr_n         (i_rst_tmr_n),
        .i_run               (run),
        .i_timebase          (i_timebase),
        .i_accepted          (accept),
        .i_accepted_tag      (i_accepted_tag),
        .i_accepting         (accepting),
        .i_fifo_write_pointer(fifo_write_pointer),
        .o_fifo_pointer      (engine_pointer[q]),
        .i_fifo_word         (engine_word[q]),
        .o_lookup_request    (o_lookup_request[q]),
        .o_lookup_tag        (o_lookup_tag[q]),
        .i_lookup_done       (i_lookup_done[q]),
        .i_lookup_response   (i_lookup_response[q]),
        .i_write_pointer     (i_write_pointer[q]),
        .i_retire_pointer    (i_retire_pointer[q]),
        .i_retire_crossing   (i_retire_crossing[q]),
        .o_read_valid        (o_read_valid[q]),
        .o_read_address      (o_read_address[q]),
        .i_read_ready        (i_read_ready[q]),
        .i_read_data_valid   (i_read_data_valid[q]),
        .i_read_data         (i_read_data[q]),
        .i_drop_ranges       (i_drop_ranges[q]),
        .i_late_ranges       (late_ranges[q]),
        .o_hold_valid        (o_hold_valid[q]),
        .o_hold_tag          (o_hold_tag[q]),
        .o_event_valid       (o_event_valid[q]),
        .o_event_word        (o_event_word[q]),
        .i_event_pop         (i_event_pop[q]),
        .o_marker_expired    (marker_expired[q]),
        .o_marker_slot       (marker_slot[q]),
        .o_hit_corrected     (hit_corrected[q]),
        .o_hit_uncorrectable (hit_uncorrectable[q]),
        .o_mismatch          (engine_mismatch[q])
    );
  end

  // EXPIRED TRIGGERS
  // A trigger is counted once when its entry leaves, if the entry or any engine reported it
  // expired.
  logic [TRIGGER_DEPTH-1:0] expired_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expired_seen_r <= '0;
    end else begin
      for (int q = 0; q < QUADRANTS; q++) begin
        if (marker_expired[q]) begin
          expired_seen_r[marker_slot[q]] <= 1'b1;
        end
      end
      if (entry_write) begin
        expired_seen_r[entry_slot] <= 1'b0;
      end
    end
  end

  // COUNT STEPS
  count_steps_t count_steps_nxt;
  count_steps_t count_steps_r;

  always_comb begin
    count_steps_nxt = '0;
    count_steps_nxt[COUNT_TRIGGERS] = COUNT_STEP_W'(run && i_trigger_valid);
    count_steps_nxt[COUNT_OVERFLOW_TRIGGERS] = COUNT_STEP_W'(overflow_trigger);
    count_steps_nxt[COUNT_EC0_OVERFLOW] = COUNT_STEP_W'(ec0_overflow);
    count_steps_nxt[COUNT_ENTRY_CORRECTED] = COUNT_STEP_W'(entry_corrected);
    count_steps_nxt[COUNT_ENTRY_UNCORRECTABLE] = COUNT_STEP_W'(entry_uncorrectable);
    count_steps_nxt[COUNT_EXPIRED_TRIGGERS] = COUNT_STEP_W'(
        head_pop && (head_pop_expired || expired_seen_r[o_head.slot]));
    count_steps_nxt[COUNT_TMR_MATCHER] = COUNT_STEP_W'(
        fifo_mismatch || (guard_mismatch != '0) || (table_mismatch != '0)
        || (engine_mismatch != '0));
    count_steps_nxt[COUNT_HIT_CORRECTED] = COUNT_STEP_W'($countones(hit_corrected));
    count_steps_nxt[COUNT_HIT_UNCORRECTABLE] = COUNT_STEP_W'($countones(hit_uncorrectable));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_steps_r <= '0;
    end else begin
      count_steps_r <= count_steps_nxt;
    end
  end

  assign o_count_steps = count_steps_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar q = 0; q < QUADRANTS; q++) begin : g_check
    a_event_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_event_valid[q]));
  end

  a_head_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_head_pop));

  a_guard_over_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guard_r.open_valid |-> (guard_r.valid && (guard_age >= open_age)));

  a_guard_within_expiry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guard_r.valid |-> (guard_age <= EXPIRY + TAG_W'(1)));

  // Every engine still short of the closed boundary lies inside the FIFO.
  a_boundary_within_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (guard_r.closed && (guard_r.settle == '0) && !engines_passed)
      |-> (boundary_lag < TRIGGER_PTR_W'(TRIGGER_DEPTH)));
`endif

endmodule
