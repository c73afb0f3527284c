// Window search of one quadrant, walking the trigger FIFO in order.
module fv_quadrant_engine
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic            [    TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                 i_run,
    input  timebase_t                            i_timebase,
    // acceptance, four cycles ahead of the FIFO write
    input  logic                                 i_accepted,
    input  logic            [         TAG_W-1:0] i_accepted_tag,
    input  logic                                 i_accepting,           // a trigger on its way
    // trigger FIFO
    input  logic            [ TRIGGER_PTR_W-1:0] i_fifo_write_pointer,
    output logic            [ TRIGGER_PTR_W-1:0] o_fifo_pointer,
    input  trigger_word_t                        i_fifo_word,
    // index lookups
    output logic                                 o_lookup_request,
    output logic            [         TAG_W-1:0] o_lookup_tag,
    input  logic                                 i_lookup_done,
    // The collector counts corrected index words, so that flag is not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  index_response_t                      i_lookup_response,
    /* verilator lint_on UNUSEDSIGNAL */
    // ring
    input  logic            [    RING_PTR_W-1:0] i_write_pointer,
    input  logic            [    RING_PTR_W-1:0] i_retire_pointer,
    input  logic            [         TAG_W-1:0] i_retire_crossing,
    output logic                                 o_read_valid,
    output logic            [   RING_ADDR_W-1:0] o_read_address,
    input  logic                                 i_read_ready,
    input  logic                                 i_read_data_valid,
    input  hit_codeword_t                        i_read_data,
    // loss tables
    input  loss_range_t     [   LOSS_RANGES-1:0] i_drop_ranges,
    input  loss_range_t     [   LOSS_RANGES-1:0] i_late_ranges,
    // retirement hold
    output logic                                 o_hold_valid,
    output logic            [         TAG_W-1:0] o_hold_tag,
    // event FIFO
    output logic                                 o_event_valid,
    output event_word_t                          o_event_word,
    input  logic                                 i_event_pop,
    // status
    output logic                                 o_marker_expired,      // pulse with the slot below
    output logic            [TRIGGER_SLOT_W-1:0] o_marker_slot,
    output logic                                 o_hit_corrected,
    output logic                                 o_hit_uncorrectable,
    output logic                                 o_mismatch
);

  localparam logic [EVENT_CREDIT_W-1:0] CREDITS = EVENT_CREDIT_W'(EVENT_DEPTH);
  localparam logic [TAG_W-1:0] DELAY = TAG_W'(READOUT_DELAY);
  localparam logic [TAG_W-1:0] EXPIRY = TAG_W'(EXPIRY_AGE);

  // TRIPLICATED STATE
  typedef struct packed {
    engine_state_e            state;
    logic [TRIGGER_PTR_W-1:0] pointer;
  } control_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } hold_t;

  typedef struct packed {
    logic [TAG_W-1:0]       lookup_tag;  // held while a lookup is requested
    logic [RING_PTR_W-1:0]  read;        // next address, start pointer until the compare
    logic [RING_PTR_W-1:0]  last;        // end pointer, first address past the range
    logic                   read_valid;  // a read with a reserved credit is on the port
    logic [IN_FLIGHT_W-1:0] in_flight;
  } search_t;

  typedef struct packed {
    logic [QUADRANT_HITS_W-1:0] hits;
    logic                       searched;      // index looked up, loss tables apply
    logic                       entry_error;
    logic                       hit_error;
    logic                       index_error;
    logic                       unwritten;     // an index entry of the window predates the reset
    logic                       expired;
    logic                       late;          // overlaps seen since the search started
    logic                       dropped;
    logic                       tables_ready;  // overlaps above hold the marker's tables
  } result_t;

  localparam control_t CONTROL_RESET = '{state: ENGINE_FETCH, pointer: '0};

  control_t                      control_r;
  control_t                      control_nxt;
  hold_t                         hold_r;
  hold_t                         hold_nxt;
  search_t                       search_r;
  search_t                       search_nxt;
  logic     [EVENT_CREDIT_W-1:0] credits_r;
  logic     [EVENT_CREDIT_W-1:0] credits_nxt;
  result_t                       result_r;
  result_t                       result_nxt;
  logic     [               4:0] mismatch;

  fv_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (control_nxt),
      .o_q       (control_r),
      .o_mismatch(mismatch[0])
  );

  fv_tmr_reg #(
      .WIDTH($bits(hold_t))
  ) u_hold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (hold_nxt),
      .o_q       (hold_r),
      .o_mismatch(mismatch[1])
  );

  fv_tmr_reg #(
      .WIDTH($bits(search_t))
  ) u_search (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (search_nxt),
      .o_q       (search_r),
      .o_mismatch(mismatch[2])
  );

  fv_tmr_reg #(
      .WIDTH      (EVENT_CREDIT_W),
      .RESET_VALUE(CREDITS)
  ) u_credits (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (credits_nxt),
      .o_q       (credits_r),
      .o_mismatch(mismatch[3])
  );

  fv_tmr_reg #(
      .WIDTH($bits(result_t))
  ) u_result (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (result_nxt),
      .o_q       (result_r),
      .o_mismatch(mismatch[4])
  );

  assign o_mismatch = |mismatch;

  // ENTRY REGISTER
  // The entry at the engine pointer is decoded and registered every cycle rather than copied
  // once, so the SECDED-protected array stays the only long-lived copy of its fields. The read
  // uses the registered pointer to keep the array multiplexer and decoder off the state logic,
  // so the register is stale for one cycle after the pointer moves.
  trigger_entry_t                     fifo_entry;
  logic                               fifo_error;
  logic                               fifo_corrected;
  entry_view_t                        entry_r;
  logic                               advance;
  logic           [TRIGGER_PTR_W-1:0] pointer_nxt;

  fv_secded_dec #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_entry_decode (
      .i_data         (i_fifo_word.data),
      .i_code         (i_fifo_word.code),
      .o_data         (fifo_entry),
      .o_corrected    (fifo_corrected),
      .o_uncorrectable(fifo_error)
  );

  // The sweep counts entry errors, so readers only take the corrected word.
  logic unused_corrected;
  assign unused_corrected = fifo_corrected;

  assign o_fifo_pointer   = control_r.pointer;

  // Slots never written hold unknown values after power-up, so a free slot reads as zero.
  logic live;

  assign live = i_fifo_write_pointer != control_r.pointer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      entry_r.valid <= live && !advance;
      entry_r.error <= live && fifo_error;
      entry_r.data  <= live ? fifo_entry : '0;
    end
  end

  // WINDOW OF THE CURRENT ENTRY
  trigger_entry_t             entry;
  logic                       record;
  logic                       expired_now;
  logic                       closed;
  logic                       loss_ready;
  logic           [TAG_W-1:0] window_low;
  logic           [TAG_W-1:0] window_high;
  logic           [TAG_W-1:0] window_span;
  logic           [TAG_W-1:0] start_tag;
  logic           [TAG_W-1:0] end_tag;

  assign entry = entry_r.data;
  assign record = entry_r.valid && !entry_r.error && (entry.kind == ENTRY_OVERFLOW);
  assign expired_now = engine_expired(i_timebase, entry);
  assign closed = window_closed(i_timebase, entry);
  assign loss_ready = tables_ready(i_timebase, entry);
  assign window_low = entry.tag - TAG_W'(entry.window_before);
  assign window_high = entry.tag + TAG_W'(entry.window_after);
  assign window_span = TAG_W'(entry.window_before) + TAG_W'(entry.window_after);
  assign start_tag = window_low + DELAY;
  assign end_tag = entry.tag + TAG_W'(close_age(entry));

  // RANGE AGAINST RETIREMENT
  // Start, end and retire pointers are compared as distances behind the write pointer.
  logic [RING_PTR_W-1:0] start_distance;
  logic [RING_PTR_W-1:0] end_distance;
  logic [RING_PTR_W-1:0] retire_distance;
  logic                  range_empty;
  logic                  range_reversed;
  logic                  end_retired;
  logic                  start_retired;

  assign start_distance = i_write_pointer - search_r.read;
  assign end_distance = i_write_pointer - search_r.last;
  assign retire_distance = i_write_pointer - i_retire_pointer;
  assign range_empty = search_r.read == search_r.last;
  assign range_reversed = end_distance > start_distance;
  assign end_retired = end_distance >= retire_distance;
  assign start_retired = start_distance > retire_distance;

  // DATA PATH
  logic        resolved;
  logic        kept;
  logic        hit_uncorrectable;
  logic        marker_write;
  end_marker_t marker;

  fv_hit_filter u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_data_valid   (i_read_data_valid),
      .i_data         (i_read_data),
      .i_window_low   (window_low),
      .i_window_span  (window_span),
      .i_marker_valid (marker_write),
      .i_marker       (marker),
      .o_resolved     (resolved),
      .o_kept         (kept),
      .o_corrected    (o_hit_corrected),
      .o_uncorrectable(hit_uncorrectable),
      .o_event_valid  (o_event_valid),
      .o_event_word   (o_event_word)
  );

  assign o_hit_uncorrectable = hit_uncorrectable;

  // The count takes a kept hit one cycle late, so the check, the window compare and the count's
  // adder do not share a cycle. The marker is written two or more cycles after the last read
  // resolves, so the count is complete by then.
  logic kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= 1'b0;
    end else begin
      kept_r <= kept;
    end
  end

  // END MARKER
  logic [LOSS_RANGES-1:0] drop_overlap;
  logic [LOSS_RANGES-1:0] late_overlap;
  logic                   uses_tables;

  assign uses_tables = result_r.searched && !result_r.entry_error;

  // Overlap ages count from a local copy of the last cycle's tag, which is kept apart from the
  // other copies so that the voted time base and its fan-out stay off the compares. Overlaps
  // are only taken after the window has closed, when every compared tag is older than both tags.
  (* keep *) logic [TAG_W-1:0] last_tag_r;

  always_ff @(posedge i_clk) begin
    last_tag_r <= i_timebase.tag;
  end

  always_comb begin
    for (int r = 0; r < LOSS_RANGES; r++) begin
      drop_overlap[r] = range_overlaps(last_tag_r, i_drop_ranges[r], window_low, window_high);
      late_overlap[r] = range_overlaps(last_tag_r, i_late_ranges[r], window_low, window_high);
    end
  end

  always_comb begin
    marker                    = '0;
    marker.slot               = control_r.pointer[TRIGGER_SLOT_W-1:0];
    marker.hits               = result_r.hits;
    marker.status.entry_error = result_r.entry_error;
    marker.status.hit_error   = result_r.hit_error;
    marker.status.index_error = result_r.index_error;
    marker.status.expired     = result_r.expired;
    marker.status.late        = uses_tables && result_r.late;
    marker.status.dropped     = uses_tables && result_r.dropped;
  end

  // WINDOW AGAINST RETIREMENT AND RESET
  // The pointers cannot show a retired window that stored nothing, because its lost hits left
  // only loss ranges, and these leave with retirement. The window's first write crossing is
  // therefore compared with the ring's retire crossing, which only moves forward. Until the
  // first retire move the crossing reads D + 1 ahead of the tag, the greatest age, so no window
  // counts as retired. The first crossing after reset counts as crossing 1, so a window starting
  // at crossing 0 or earlier reaches back before the reset.
  logic window_retired;
  logic window_before_reset;

  assign window_retired = tag_age(last_tag_r, i_retire_crossing) < tag_age(last_tag_r, start_tag);
  assign window_before_reset = {1'b0, tag_age(i_timebase.tag, window_low)} >= i_timebase.crossings;

  // NEXT STATE
  engine_state_e                  state_nxt;
  logic                           abort;
  logic                           accept;
  logic                           load;
  logic          [RING_PTR_W-1:0] read_next;
  logic          [RING_PTR_W-1:0] read_after;
  logic                           reading;
  logic                           load_accepted;
  logic                           load_waiting;
  logic                           credit;
  logic                           pop;
  logic                           lookup_failed;
  logic                           lookup_uncorrectable;
  logic                           hold_aged;

  assign accept = search_r.read_valid && i_read_ready;
  assign credit = credits_r != '0;
  assign abort = entry_r.error || expired_now;

  // The ring's ready comes from its write pointer late in the cycle. Every term it reaches is
  // formed for both outcomes, and the ready only picks one.
  assign read_next = search_r.read + RING_PTR_W'(1);
  assign read_after = accept ? read_next : search_r.read;
  assign reading = (control_r.state == ENGINE_READ) && !abort && credit;
  assign load_accepted = reading && (read_next != search_r.last);
  assign load_waiting = reading && !search_r.read_valid && (search_r.read != search_r.last);

  assign pop = i_run && i_event_pop;
  assign lookup_failed = result_r.index_error || result_r.unwritten;
  assign hold_aged = hold_r.valid && (tag_age(i_timebase.tag, hold_r.tag) > EXPIRY);

  // An entry not written since reset belongs to a window reaching back before the reset and is
  // reported as expired. Its code bits are whatever the RAM held, so its error flag is ignored.
  assign lookup_uncorrectable = i_lookup_response.error && !i_lookup_response.unwritten;

  always_comb begin
    state_nxt = control_r.state;
    hold_nxt = hold_r;
    search_nxt = search_r;
    result_nxt = result_r;
    load = 1'b0;
    advance = 1'b0;
    marker_write = 1'b0;

    // returning reads
    search_nxt.in_flight = search_r.in_flight + IN_FLIGHT_W'(accept) - IN_FLIGHT_W'(resolved);
    if (kept_r) begin
      result_nxt.hits = result_r.hits + QUADRANT_HITS_W'(1);
    end
    if (hit_uncorrectable) begin
      result_nxt.hit_error = 1'b1;
    end

    // Overlaps are kept from the start of the search. A marker that waits for a credit past the
    // expiry age lets the hold go, and retirement can then clear the window's ranges from the
    // tables before the marker is written.
    if (uses_tables) begin
      result_nxt.late = result_r.late || (late_overlap != '0);
      result_nxt.dropped = result_r.dropped || (drop_overlap != '0);
    end

    // The marker takes its flags from the result register, so it goes out one cycle after the
    // tables are ready. This keeps the tag and the table compares off the event encoder.
    result_nxt.tables_ready = loss_ready;

    // A hold kept past the expiry age moves with the current crossing at that age. Otherwise a
    // long stall in the marker state would wrap it round to a young tag.
    if (hold_aged) begin
      hold_nxt.tag = i_timebase.tag - EXPIRY;
    end

    // An engine without a hold takes that of a trigger from its acceptance, four cycles before
    // the entry can be fetched. A held trigger covers every later one whose T is no older, and
    // the matcher's guard covers the others.
    if (i_accepted && !hold_r.valid) begin
      hold_nxt = '{valid: 1'b1, tag: hold_crossing(i_accepted_tag)};
    end

    case (control_r.state)
      ENGINE_FETCH: begin
        if (entry_r.valid && entry_r.error) begin
          result_nxt.entry_error = 1'b1;
          state_nxt = ENGINE_MARKER;
        end else if (record) begin
          advance = 1'b1;
        end else if (entry_r.valid && expired_now) begin
          result_nxt.expired = 1'b1;
          state_nxt = ENGINE_MARKER;
        end else if (entry_r.valid) begin
          hold_nxt  = '{valid: 1'b1, tag: hold_tag(entry)};
          state_nxt = ENGINE_WAIT;
        end else if ((control_r.pointer == i_fifo_write_pointer) && !i_accepting) begin
          hold_nxt.valid = 1'b0;
        end
      end

      ENGINE_WAIT: begin
        if (entry_r.error) begin
          result_nxt.entry_error = 1'b1;
          state_nxt = ENGINE_MARKER;
        end else if (expired_now) begin
          result_nxt.expired = 1'b1;
          state_nxt = ENGINE_MARKER;
        end else if (closed) begin
          result_nxt.searched = 1'b1;
          search_nxt.lookup_tag = start_tag;
          state_nxt = ENGINE_LOOKUP_START;
        end
      end

      // A lookup runs to its done even if the entry turns uncorrectable. The compare stops.
      ENGINE_LOOKUP_START: begin
        if (i_lookup_done) begin
          search_nxt.read = i_lookup_response.pointer;
          search_nxt.lookup_tag = end_tag;
          result_nxt.index_error = lookup_uncorrectable;
          result_nxt.unwritten = i_lookup_response.unwritten;
          state_nxt = ENGINE_LOOKUP_END;
        end
      end

      // The window is judged against retirement and reset here. Retire targets formed before the
      // trigger's hold or guard reached the ring have been applied by then, and that hold or guard
      // keeps retirement behind the window afterwards.
      ENGINE_LOOKUP_END: begin
        if (i_lookup_done) begin
          search_nxt.last = i_lookup_response.pointer;
          result_nxt.index_error = result_r.index_error || lookup_uncorrectable;
          result_nxt.unwritten = result_r.unwritten || i_lookup_response.unwritten;
          result_nxt.expired = result_nxt.unwritten || window_retired || window_before_reset;
          state_nxt = ENGINE_COMPARE;
        end
      end

      // A window found retired or before the reset keeps its flag, and the hits still in the ring
      // are read. An empty range is otherwise clean. After a failed lookup the pointers are not
      // compared.
      ENGINE_COMPARE: begin
        state_nxt = ENGINE_MARKER;
        if (entry_r.error) begin
          result_nxt.entry_error = 1'b1;
        end else if (expired_now) begin
          result_nxt.expired = 1'b1;
        end else if (lookup_failed) begin
          state_nxt = ENGINE_MARKER;
        end else if (range_reversed) begin
          result_nxt.index_error = 1'b1;
        end else if (!range_empty && end_retired) begin
          result_nxt.expired = 1'b1;
        end else if (!range_empty) begin
          if (start_retired) begin
            search_nxt.read = i_retire_pointer;
            result_nxt.expired = 1'b1;
          end
          state_nxt = ENGINE_READ;
        end
      end

      // A read on the port already holds a credit and stays until accepted. An entry that
      // expires or turns uncorrectable stops the search once the reads in flight are back.
      ENGINE_READ: begin
        load = accept ? load_accepted : load_waiting;
        search_nxt.read = read_after;
        search_nxt.read_valid = (search_r.read_valid && !accept) || load;
        if (entry_r.error) begin
          result_nxt.entry_error = 1'b1;
        end else if (expired_now) begin
          result_nxt.expired = 1'b1;
        end
        if (!search_r.read_valid && (search_r.in_flight == '0)
            && ((search_r.read == search_r.last) || abort)) begin
          state_nxt = ENGINE_MARKER;
        end
      end

      ENGINE_MARKER: begin
        if (credit && (!uses_tables || result_r.tables_ready)) begin
          marker_write = 1'b1;
          advance = 1'b1;
          result_nxt = '0;
          state_nxt = ENGINE_FETCH;
        end
      end

      default: begin
        state_nxt = ENGINE_FETCH;
      end
    endcase
  end

  // ENGINE POINTER
  // The FIFO keeps an entry until this pointer has passed it, which covers the overflow records
  // that the engine skips without a marker.
  assign pointer_nxt = control_r.pointer + TRIGGER_PTR_W'(advance);
  assign control_nxt = '{state: state_nxt, pointer: pointer_nxt};

  // CREDITS
  // One credit is taken per read put on the port and given back when its word is discarded.
  logic [EVENT_CREDIT_W-1:0] credits_kept;
  logic [EVENT_CREDIT_W-1:0] credits_taken;

  assign credits_kept = credits_r - EVENT_CREDIT_W'(marker_write)
      + EVENT_CREDIT_W'(resolved && !kept) + EVENT_CREDIT_W'(pop);
  assign credits_taken = credits_kept - EVENT_CREDIT_W'(1);
  assign credits_nxt = (accept ? load_accepted : load_waiting) ? credits_taken : credits_kept;

  // OUTPUTS
  assign o_lookup_request = (control_r.state == ENGINE_LOOKUP_START)
      || (control_r.state == ENGINE_LOOKUP_END);
  assign o_lookup_tag = search_r.lookup_tag;
  assign o_read_valid = search_r.read_valid;
  assign o_read_address = search_r.read[RING_ADDR_W-1:0];
  assign o_hold_valid = hold_r.valid;
  assign o_hold_tag = hold_r.tag;
  assign o_marker_expired = marker_write && marker.status.expired;
  assign o_marker_slot = marker.slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [TRIGGER_PTR_W-1:0] FIFO_DEPTH = TRIGGER_PTR_W'(TRIGGER_DEPTH);
  localparam logic [IN_FLIGHT_W-1:0] IN_FLIGHT_MAX = IN_FLIGHT_W'(4);
  localparam logic [RING_PTR_W-1:0] RING_SIZE = RING_PTR_W'(RING_DEPTH);

  a_pointer_within_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fifo_write_pointer - control_r.pointer) <= FIFO_DEPTH);

  a_advance_only_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance |-> (entry_r.valid && (control_r.pointer != i_fifo_write_pointer)));

  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDITS);

  a_load_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load == ((control_r.state == ENGINE_READ) && !abort && credit
               && (read_after != search_r.last) && (!search_r.read_valid || accept)));

  a_credit_for_every_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load || marker_write) |-> credit);

  a_in_flight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_r.in_flight <= IN_FLIGHT_MAX);

  a_count_complete_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_write |-> !kept_r);

  a_read_inside_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_valid |-> ((control_r.state == ENGINE_READ)
                        && ((search_r.last - search_r.read) != '0)
                        && ((search_r.last - search_r.read) <= RING_SIZE)));

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_read_valid && !i_read_ready) |=> (o_read_valid && $stable(
      o_read_address
  )));

  a_lookup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lookup_request && !i_lookup_done) |=> (o_lookup_request && $stable(
      o_lookup_tag
  )));

  a_lookup_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_done |-> o_lookup_request);

  a_data_only_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_data_valid |-> (search_r.in_flight != '0));

  a_marker_for_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_write |-> entry_r.valid);

  a_marker_slot_is_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_write |=> (o_event_valid && o_event_word.data.marker
                        && (o_event_word.data.payload[HIT_W-1-:TRIGGER_SLOT_W]
                            == $past(
      control_r.pointer[TRIGGER_SLOT_W-1:0]
  ))));

  // The hold steps one crossing past the expiry age before it is pulled back.
  a_hold_within_expiry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r.valid |-> (tag_age(
      i_timebase.tag, hold_r.tag
  ) <= EXPIRY + TAG_W'(1)));

  a_hold_while_searching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.state inside {ENGINE_WAIT, ENGINE_LOOKUP_START, ENGINE_LOOKUP_END,
                               ENGINE_COMPARE, ENGINE_READ}) |-> hold_r.valid);
`endif

endmodule
