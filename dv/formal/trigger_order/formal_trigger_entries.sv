// Proof wrapper for the trigger FIFO and its registered head with one watched entry.
module formal_trigger_entries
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
    input logic      [        L1ID_W-1:0] i_trigger_l1id,
    input logic                           i_ec0,
    input logic                           i_head_pop,
    input logic      [ENGINE_READERS-1:0] i_engine_step,
    input logic      [     QUADRANTS-1:0] i_ring_low,
    input logic                           i_watch
);

  // Entries carry any L1ID here, since only their order is checked.
  trigger_t trigger;

  assign trigger = '{
          trigger_type: i_trigger_type,
          tag: i_trigger_tag,
          l1id: i_trigger_l1id,
          bcid: i_trigger_bcid
      };

  // TRIGGER FIFO AND HEAD
  trigger_word_t [ENGINE_READERS-1:0]                    engine_word;
  logic                                                  head_pop;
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
  trigger_head_t                                         head;
  logic                                                  pop_expired;
  logic                                                  pop_uncorrectable;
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
      .i_head_pop           (head_pop),
      .i_pop_uncorrectable  (pop_uncorrectable),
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

  fv_trigger_head u_head (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_run              (i_rst_n),
      .i_timebase         (i_timebase),
      .i_valid            (head_valid),
      .i_slot             (head_slot),
      .i_word             (head_word),
      .o_head             (head),
      .i_head_pop         (i_head_pop),
      .o_pop              (head_pop),
      .o_pop_expired      (pop_expired),
      .o_pop_uncorrectable(pop_uncorrectable)
  );

  // ENVIRONMENT
  // The builder pops a valid, closed head. The engines move on at any time.
  logic started_r = 1'b0;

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
    assume (!i_head_pop || (head.valid && head.closed));
  end

  // HEAD FIELDS OF AN ENTRY
  // The fields that the head decodes for the builder, in the head's own form.
  typedef struct packed {
    logic                      overflow;
    logic [L1ID_W-1:0]         l1id;
    logic [RECORD_COUNT_W-1:0] count;
    logic [RECORD_COUNT_W-1:0] count_ec0;
    logic                      ec0_overflow;
  } frame_fields_t;

  function automatic frame_fields_t entry_fields(input trigger_entry_t entry);
    frame_fields_t fields;
    fields.overflow     = entry.kind == ENTRY_OVERFLOW;
    fields.l1id         = entry.l1id;
    fields.count        = fields.overflow ? entry.bcid : '0;
    fields.count_ec0    = fields.overflow ? {entry.window_before[WINDOW_W-1:1], entry.tag} : '0;
    fields.ec0_overflow = fields.overflow && entry.window_before[0];
    return fields;
  endfunction

  frame_fields_t head_fields;

  always_comb begin
    head_fields.overflow     = head.overflow;
    head_fields.l1id         = head.l1id;
    head_fields.count        = head.overflow ? head.count : '0;
    head_fields.count_ec0    = head.overflow ? head.count_ec0 : '0;
    head_fields.ec0_overflow = head.overflow && head.ec0_overflow;
  end

  // POINTERS
  logic [ TRIGGER_PTR_W-1:0] occupancy;
  logic [TRIGGER_SLOT_W-1:0] builder_slot;

  assign occupancy    = u_fifo.pointers_r.write - u_fifo.pointers_r.builder;
  assign builder_slot = u_fifo.pointers_r.builder[TRIGGER_SLOT_W-1:0];

  // WATCHED ENTRY
  // One entry write, chosen freely, is followed through the FIFO. The entries ahead of it leave
  // first, and it leaves with the head fields it was written with.
  logic                               watch_taken;
  logic                               watch_leaves;
  logic                               watch_set_r;
  logic          [ TRIGGER_PTR_W-1:0] ahead_r;
  logic          [TRIGGER_SLOT_W-1:0] watch_slot_r;
  frame_fields_t                      watched_r;
  logic          [TRIGGER_SLOT_W-1:0] watch_slot_offset;
  trigger_word_t                      watch_word;

  assign watch_leaves = head_pop && watch_set_r && (ahead_r == '0);
  assign watch_taken = entry_write && i_watch && (!watch_set_r || watch_leaves);
  assign watch_slot_offset = watch_slot_r - builder_slot;
  assign watch_word = u_fifo.u_entries.memory[watch_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_set_r <= 1'b0;
    end else if (watch_taken) begin
      watch_set_r <= 1'b1;
    end else if (watch_leaves) begin
      watch_set_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_taken) begin
      ahead_r      <= occupancy - TRIGGER_PTR_W'(head_pop);
      watch_slot_r <= entry_slot;
      watched_r    <= entry_fields(u_fifo.new_entry);
    end else if (head_pop) begin
      ahead_r <= ahead_r - TRIGGER_PTR_W'(1);
    end
  end

  // ENTRY ORDER PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (!head.valid || !head.entry_error);
      assert (occupancy <= TRIGGER_PTR_W'(TRIGGER_DEPTH));
      assert (!head_pop || (occupancy != '0));
      if (watch_leaves) begin
        assert (head_fields == watched_r);
      end
      if (watch_set_r) begin
        assert (ahead_r < occupancy);
        assert (TRIGGER_PTR_W'(watch_slot_offset) == ahead_r);
        assert (entry_fields(watch_word.data) == watched_r);
      end
    end
  end

  // HEAD AND SWEEP COPIES
  // The two head registers, the sweep word and the repaired entry are copies of held entries.
  // A sweep write-back changes only the expired bit here, which the head fields leave out.
  trigger_word_t builder_word;
  trigger_word_t sweep_word;
  trigger_word_t repair_word;

  assign builder_word = u_fifo.u_entries.memory[builder_slot];
  assign sweep_word   = u_fifo.u_entries.memory[u_fifo.sweep_slot_r];
  assign repair_word  = u_fifo.u_entries.memory[u_fifo.repair_slot_r];

  always_comb begin
    if (started_r && i_rst_n) begin
      if (u_fifo.head_valid_r) begin
        assert (occupancy != '0);
        assert (u_fifo.head_slot_r == builder_slot);
        assert (entry_fields(u_fifo.head_word_r.data) == entry_fields(builder_word.data));
      end
      if (u_fifo.sweep_write) begin
        assert (entry_fields(u_fifo.repair_entry_r) == entry_fields(repair_word.data));
      end
      assert (!u_fifo.sweep_occupied_r
              || (u_fifo.sweep_slot_r == u_fifo.pointers_r.sweep - TRIGGER_SLOT_W'(1)));
      if (head.valid) begin
        assert (occupancy != '0);
        assert (head.slot == builder_slot);
        assert (head_fields == entry_fields(builder_word.data));
      end
      if (u_fifo.sweep_live) begin
        assert (entry_fields(u_fifo.sweep_word_r.data) == entry_fields(sweep_word.data));
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (watch_leaves && (occupancy > TRIGGER_PTR_W'(1)));
    end
  end

endmodule
