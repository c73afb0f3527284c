// Proof wrapper for the entries the trigger FIFO forms from accepted triggers.
module formal_trigger_record
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input timebase_t                      i_timebase,
    input logic      [      WINDOW_W-1:0] i_window_before,
    input logic      [      WINDOW_W-1:0] i_window_after,
    input logic      [  LATE_BOUND_W-1:0] i_search_late_bound,
    input logic                           i_trigger_valid,
    input logic      [               1:0] i_trigger_type,
    input logic      [         TAG_W-1:0] i_trigger_tag,
    input logic      [        BCID_W-1:0] i_trigger_bcid,
    input logic                           i_ec0,
    input logic                           i_head_pop,
    input logic      [ENGINE_READERS-1:0] i_engine_step,
    input logic      [     QUADRANTS-1:0] i_ring_low,
    input logic                           i_watch
);

  localparam int ORDINAL_W = 20;

  // L1ID SOURCE
  // The fast-command unit numbers accepted triggers and restarts from 0 after an EC0, which
  // applies after a trigger in the same cycle.
  logic     [L1ID_W-1:0] l1id_r;
  trigger_t              trigger;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ec0) begin
      l1id_r <= '0;
    end else if (i_trigger_valid) begin
      l1id_r <= l1id_r + L1ID_W'(1);
    end
  end

  assign trigger = '{
          trigger_type: i_trigger_type,
          tag: i_trigger_tag,
          l1id: l1id_r,
          bcid: i_trigger_bcid
      };

  // TRIGGER FIFO
  trigger_word_t [ENGINE_READERS-1:0]                    engine_word;
  logic                                                  head_valid;
  logic          [TRIGGER_SLOT_W-1:0]                    head_slot;
  trigger_word_t                                         head_word;
  logic          [ TRIGGER_PTR_W-1:0]                    write_pointer;
  logic                                                  busy;
  logic                                                  entry_write;
  logic          [TRIGGER_SLOT_W-1:0]                    entry_slot;
  logic                                                  overflow_trigger;
  logic                                                  ec0_overflow;
  logic                                                  entry_corrected;
  logic          [               1:0]                    entry_uncorrectable;
  logic                                                  fifo_mismatch;
  logic          [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] engine_pointer;

  fv_trigger_fifo u_fifo (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rst_tmr_n          ({TMR_COPIES{i_rst_n}}),
      .i_run                (i_rst_n),
      .i_tag                (i_timebase.tag),
      .i_window_before      (i_window_before),
      .i_window_after       (i_window_after),
      .i_search_late_bound  (i_search_late_bound),
      .i_trigger_valid      (i_trigger_valid),
      .i_trigger            (trigger),
      .i_ec0                (i_ec0),
      .i_engine_pointer     (engine_pointer),
      .o_engine_word        (engine_word),
      .i_head_pop           (i_head_pop),
      .i_pop_uncorrectable  (1'b0),
      .o_head_valid         (head_valid),
      .o_head_slot          (head_slot),
      .o_head_word          (head_word),
      .o_write_pointer      (write_pointer),
      .i_ring_low           (i_ring_low),
      .o_busy               (busy),
      .o_entry_write        (entry_write),
      .o_entry_slot         (entry_slot),
      .o_overflow_trigger   (overflow_trigger),
      .o_ec0_overflow       (ec0_overflow),
      .o_entry_corrected    (entry_corrected),
      .o_entry_uncorrectable(entry_uncorrectable),
      .o_mismatch           (fifo_mismatch)
  );

  // ENVIRONMENT
  // The builder pops only a held entry and the engines move on, both at any time. A record counts
  // at most 4,095 triggers before it saturates.
  localparam logic [RECORD_COUNT_W-1:0] COUNT_MAX = '1;

  logic             started_r = 1'b0;
  overflow_record_t record;

  assign record = u_fifo.u_record.record_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  formal_engine_pointers u_engines (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_started      (started_r),
      .i_step         (i_engine_step),
      .i_write_pointer(write_pointer),
      .o_pointer      (engine_pointer)
  );

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_head_pop || (u_fifo.unpopped != '0));
    if (u_fifo.record_absorb && record.valid) begin
      assume (record.ec0_seen ? (record.count_ec0 != COUNT_MAX) : (record.count != COUNT_MAX));
    end
  end

  // FRAMES OF AN ENTRY
  // A trigger entry stands for one trigger and a record for every trigger it counts. Triggers
  // that a record counts after a second EC0 carry wrong L1IDs by design and are flagged.
  function automatic logic [ORDINAL_W-1:0] entry_frames(input trigger_entry_t entry);
    if (entry.kind == ENTRY_OVERFLOW) begin
      return ORDINAL_W'(entry.bcid) + ORDINAL_W'({entry.window_before[WINDOW_W-1:1], entry.tag});
    end
    return ORDINAL_W'(1);
  endfunction

  function automatic logic l1id_matches(input trigger_entry_t entry,
                                        input logic [ORDINAL_W-1:0] offset,
                                        input logic [L1ID_W-1:0] l1id);
    if (entry.kind != ENTRY_OVERFLOW) begin
      return entry.l1id == l1id;
    end else if (offset < ORDINAL_W'(entry.bcid)) begin
      return entry.l1id + L1ID_W'(offset) == l1id;
    end
    return entry.window_before[0] || (L1ID_W'(offset - ORDINAL_W'(entry.bcid)) == l1id);
  endfunction

  function automatic trigger_entry_t record_as_entry(input overflow_record_t waiting);
    trigger_entry_t entry;
    entry               = '0;
    entry.kind          = ENTRY_OVERFLOW;
    entry.l1id          = waiting.first;
    entry.bcid          = waiting.count;
    entry.tag           = waiting.count_ec0[TAG_W-1:0];
    entry.window_before = {waiting.count_ec0[RECORD_COUNT_W-1:TAG_W], waiting.ec0_overflow};
    return entry;
  endfunction

  // ORDINALS
  // Accepted triggers are numbered in order. Entries must cover them one after another without
  // a gap or an overlap, so the next entry starts at the first trigger not yet in an entry.
  logic                 trigger_accepted;
  logic [ORDINAL_W-1:0] triggers_r;
  logic [ORDINAL_W-1:0] entered_r;
  logic [ORDINAL_W-1:0] record_ordinal_r;
  logic [ORDINAL_W-1:0] entry_first;
  logic [ORDINAL_W-1:0] entry_count;
  logic [ORDINAL_W-1:0] triggers_after;

  assign trigger_accepted = i_rst_n && i_trigger_valid;
  assign entry_first = u_fifo.record_place ? record_ordinal_r : triggers_r;
  assign entry_count = entry_frames(u_fifo.new_entry);
  assign triggers_after = triggers_r + ORDINAL_W'(trigger_accepted);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      triggers_r <= '0;
      entered_r  <= '0;
    end else begin
      triggers_r <= triggers_after;
      if (entry_write) begin
        entered_r <= entry_first + entry_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_fifo.record_absorb && !record.valid) begin
      record_ordinal_r <= triggers_r;
    end
  end

  // WATCHED TRIGGER
  // One accepted trigger, chosen freely, is followed until the entry that holds it is written.
  logic                 watch_taken;
  logic                 watch_set_r;
  logic [ORDINAL_W-1:0] watch_ordinal_r;
  logic [   L1ID_W-1:0] watch_l1id_r;
  logic                 watching;
  logic [ORDINAL_W-1:0] watch_ordinal;
  logic [   L1ID_W-1:0] watch_l1id;
  logic                 watch_entered;

  assign watch_taken = trigger_accepted && i_watch && !watch_set_r;
  assign watching = watch_set_r || watch_taken;
  assign watch_ordinal = watch_set_r ? watch_ordinal_r : triggers_r;
  assign watch_l1id = watch_set_r ? watch_l1id_r : l1id_r;
  assign watch_entered = watching && entry_write && ((watch_ordinal - entry_first) < entry_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_set_r <= 1'b0;
    end else begin
      watch_set_r <= watching && !watch_entered;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_taken) begin
      watch_ordinal_r <= triggers_r;
      watch_l1id_r    <= l1id_r;
    end
  end

  // ENTRY PROPERTIES
  trigger_entry_t record_entry;

  assign record_entry = record_as_entry(record);

  always_comb begin
    if (started_r && i_rst_n) begin
      if (entry_write) begin
        assert (entry_first == entered_r);
        assert (entry_first + entry_count == triggers_after);
        assert (u_fifo.new_entry.kind inside {ENTRY_TRIGGER, ENTRY_OVERFLOW});
      end
      if (watch_entered) begin
        assert (l1id_matches(u_fifo.new_entry, watch_ordinal - entry_first, watch_l1id));
      end
      if (!record.valid) begin
        assert (entered_r == triggers_r);
      end else begin
        assert (record_ordinal_r == entered_r);
        assert (record.count != '0);
        assert (record.ec0_seen || (record.count_ec0 == '0));
        assert (record_ordinal_r + entry_frames(record_entry) == triggers_r);
        assert (record.ec0_seen || (record.first + L1ID_W'(record.count) == l1id_r));
        assert (!record.ec0_seen || record.ec0_overflow || (L1ID_W'(record.count_ec0) == l1id_r));
      end
      if (watch_set_r) begin
        assert (record.valid);
        assert ((watch_ordinal_r - record_ordinal_r) < entry_frames(record_entry));
        assert (l1id_matches(record_entry, watch_ordinal_r - record_ordinal_r, watch_l1id_r));
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (watch_entered && u_fifo.record_place && (watch_ordinal != entry_first));
      cover (u_fifo.record_place && record.ec0_seen && (record.count_ec0 != '0));
    end
  end

endmodule
