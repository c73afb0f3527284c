// Trigger FIFO storage, pointers, overflow record and scrubbing sweep.
module fv_trigger_fifo
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic          [    TMR_COPIES-1:0]                    i_rst_tmr_n,
    input  logic                                                  i_run,
    input  logic          [         TAG_W-1:0]                    i_tag,
    input  logic          [      WINDOW_W-1:0]                    i_window_before,
    input  logic          [      WINDOW_W-1:0]                    i_window_after,
    input  logic          [  LATE_BOUND_W-1:0]                    i_search_late_bound,
    input  logic                                                  i_trigger_valid,
    input  trigger_t                                              i_trigger,
    input  logic                                                  i_ec0,
    // engine reads
    input  logic          [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] i_engine_pointer,
    output trigger_word_t [ENGINE_READERS-1:0]                    o_engine_word,
    // head read
    input  logic                                                  i_head_pop,
    input  logic                                                  i_pop_uncorrectable,
    output logic                                                  o_head_valid,
    output logic          [TRIGGER_SLOT_W-1:0]                    o_head_slot,
    output trigger_word_t                                         o_head_word,
    // pointers
    output logic          [ TRIGGER_PTR_W-1:0]                    o_write_pointer,
    // status
    input  logic          [     QUADRANTS-1:0]                    i_ring_low,
    output logic                                                  o_busy,
    output logic                                                  o_entry_write,
    output logic          [TRIGGER_SLOT_W-1:0]                    o_entry_slot,
    output logic                                                  o_overflow_trigger,
    output logic                                                  o_ec0_overflow,
    output logic                                                  o_entry_corrected,
    output logic          [               1:0]                    o_entry_uncorrectable,
    output logic                                                  o_mismatch
);

  localparam logic [TRIGGER_PTR_W-1:0] DEPTH = TRIGGER_PTR_W'(TRIGGER_DEPTH);
  localparam logic [TRIGGER_PTR_W-1:0] BUSY_LEVEL = TRIGGER_PTR_W'(BUSY_OCCUPANCY);
  localparam int READ_PORTS = ENGINE_READERS + 2;
  localparam int HEAD_PORT = ENGINE_READERS;
  localparam int SWEEP_PORT = ENGINE_READERS + 1;
  localparam int SWEEP_WRITE = 0;
  localparam int ENTRY_WRITE = 1;  // higher port, wins over a sweep write-back

  // TRIPLICATED POINTERS
  typedef struct packed {
    logic [TRIGGER_PTR_W-1:0]  write;
    logic [TRIGGER_PTR_W-1:0]  builder;
    logic [TRIGGER_SLOT_W-1:0] sweep;
  } pointers_t;

  pointers_t       pointers_r;
  pointers_t       pointers_nxt;
  logic      [1:0] mismatch;

  fv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (pointers_nxt),
      .o_q       (pointers_r),
      .o_mismatch(mismatch[0])
  );

  // FREE ENTRIES
  // An entry stays taken until the builder and every engine have passed it. An engine skips an
  // overflow record without a marker, so it may still sit on a record the builder has popped.
  logic [ TRIGGER_PTR_W-1:0]                    unpopped;
  logic [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] engine_lag;
  logic [ENGINE_READERS-1:0]                    engine_lapped;
  logic [ENGINE_READERS-1:0]                    engine_busy;
  logic                                         entry_free;
  logic                                         head_pop;

  assign unpopped = pointers_r.write - pointers_r.builder;

  // A reader a whole depth behind sits on the slot the next entry goes to. The compare with the
  // wrap bit flipped keeps the subtractions off the write path.
  for (genvar i = 0; i < ENGINE_READERS; i++) begin : g_engine_lag
    assign engine_lag[i] = pointers_r.write - i_engine_pointer[i];
    assign engine_lapped[i] = i_engine_pointer[i] == (pointers_r.write ^ DEPTH);
    assign engine_busy[i] = engine_lag[i] >= BUSY_LEVEL;
  end

  assign entry_free = (unpopped != DEPTH) && (engine_lapped == '0);
  assign head_pop   = i_run && i_head_pop;

  // Slot holds an entry per the registered pointers.
  function automatic logic slot_occupied(input logic [TRIGGER_PTR_W-1:0] write,
                                         input logic [TRIGGER_PTR_W-1:0] builder,
                                         input logic [TRIGGER_SLOT_W-1:0] slot);
    logic [TRIGGER_SLOT_W-1:0] offset;
    offset = slot - builder[TRIGGER_SLOT_W-1:0];
    return TRIGGER_PTR_W'(offset) < (write - builder);
  endfunction

  // OVERFLOW RECORD
  // The waiting flag is read by an assertion only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           record_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           record_absorb;
  logic           record_place;
  trigger_entry_t record_entry;

  fv_overflow_record u_record (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rst_tmr_n    (i_rst_tmr_n),
      .i_run          (i_run),
      .i_trigger_valid(i_trigger_valid),
      .i_trigger_type (i_trigger.trigger_type),
      .i_l1id         (i_trigger.l1id),
      .i_ec0          (i_ec0),
      .i_entry_free   (entry_free),
      .o_waiting      (record_waiting),
      .o_absorb       (record_absorb),
      .o_place        (record_place),
      .o_entry        (record_entry),
      .o_ec0_overflow (o_ec0_overflow),
      .o_mismatch     (mismatch[1])
  );

  // NEW ENTRY
  trigger_entry_t                      trigger_entry;
  trigger_entry_t                      new_entry;
  logic           [TRIGGER_CODE_W-1:0] trigger_code;
  logic           [TRIGGER_CODE_W-1:0] record_code;
  logic           [TRIGGER_CODE_W-1:0] new_code;
  logic                                trigger_write;
  logic                                entry_write;

  always_comb begin
    trigger_entry               = '0;
    trigger_entry.kind          = ENTRY_TRIGGER;
    trigger_entry.trigger_type  = i_trigger.trigger_type;
    trigger_entry.l1id          = i_trigger.l1id;
    trigger_entry.bcid          = i_trigger.bcid;
    trigger_entry.tag           = i_trigger.tag;
    trigger_entry.window_before = i_window_before;
    trigger_entry.window_after  = i_window_after;
    trigger_entry.late_bound    = i_search_late_bound;
  end

  assign trigger_write = i_run && i_trigger_valid && !record_absorb;
  assign entry_write = trigger_write || record_place;
  assign new_entry = record_place ? record_entry : trigger_entry;

  fv_secded_enc #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_trigger_encode (
      .i_data(trigger_entry),
      .o_code(trigger_code)
  );

  fv_secded_enc #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_record_encode (
      .i_data(record_entry),
      .o_code(record_code)
  );

  // Both entries are encoded, and the free-entry decision only picks one.
  assign new_code = record_place ? record_code : trigger_code;

  // SWEEP READ STAGE
  trigger_word_t                       sweep_word_r;
  logic           [TRIGGER_SLOT_W-1:0] sweep_slot_r;
  logic                                sweep_occupied_r;

  // SWEEP CHECK STAGE
  trigger_entry_t                      sweep_entry;
  trigger_entry_t                      sweep_fixed;
  logic                                sweep_corrected;
  logic                                sweep_uncorrectable;
  logic                                sweep_live;
  logic                                sweep_expire;
  logic                                sweep_repair;
  logic           [ TRIGGER_DEPTH-1:0] counted_r;

  fv_secded_dec #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_sweep_decode (
      .i_data         (sweep_word_r.data),
      .i_code         (sweep_word_r.code),
      .o_data         (sweep_entry),
      .o_corrected    (sweep_corrected),
      .o_uncorrectable(sweep_uncorrectable)
  );

  // The entry must be live both when read and now, so a slot freed or refilled in between is
  // never written back with stale contents.
  assign sweep_live = i_run && sweep_occupied_r && slot_occupied(
      pointers_r.write, pointers_r.builder, sweep_slot_r
  );
  assign sweep_expire = (sweep_entry.kind == ENTRY_TRIGGER) && !sweep_entry.expired && (tag_age(
      i_tag, sweep_entry.tag
  ) >= TAG_W'(EXPIRY_AGE));
  assign sweep_repair = sweep_live && !sweep_uncorrectable && (sweep_corrected || sweep_expire);

  always_comb begin
    sweep_fixed = sweep_entry;
    if (sweep_expire) begin
      sweep_fixed.expired = 1'b1;
    end
  end

  // SWEEP WRITE STAGE
  // The repaired entry is registered before it is encoded, so the decoder and the encoder are
  // never in one cycle. The slot is checked once more, and it cannot have been freed and filled
  // again in between, because a freed slot stays free for at least a cycle.
  trigger_entry_t                      repair_entry_r;
  logic           [TRIGGER_SLOT_W-1:0] repair_slot_r;
  logic                                repair_r;
  logic           [TRIGGER_CODE_W-1:0] repair_code;
  logic                                sweep_write;

  fv_secded_enc #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_sweep_encode (
      .i_data(repair_entry_r),
      .o_code(repair_code)
  );

  assign sweep_write = i_run && repair_r && slot_occupied(
      pointers_r.write, pointers_r.builder, repair_slot_r
  );

  // STORAGE
  logic          [READ_PORTS-1:0][TRIGGER_SLOT_W-1:0] read_slot;
  trigger_word_t [READ_PORTS-1:0]                     read_word;
  logic          [           1:0]                     write_enable;
  logic          [           1:0][TRIGGER_SLOT_W-1:0] write_slot;
  trigger_word_t [           1:0]                     write_word;

  assign write_enable[SWEEP_WRITE] = sweep_write;
  assign write_slot[SWEEP_WRITE]   = repair_slot_r;
  assign write_word[SWEEP_WRITE]   = '{data: repair_entry_r, code: repair_code};
  assign write_enable[ENTRY_WRITE] = entry_write;
  assign write_slot[ENTRY_WRITE]   = pointers_r.write[TRIGGER_SLOT_W-1:0];
  assign write_word[ENTRY_WRITE]   = '{data: new_entry, code: new_code};

  for (genvar i = 0; i < ENGINE_READERS; i++) begin : g_engine_read
    assign read_slot[i] = i_engine_pointer[i][TRIGGER_SLOT_W-1:0];
    assign o_engine_word[i] = read_word[i];
  end
  assign read_slot[HEAD_PORT]  = pointers_r.builder[TRIGGER_SLOT_W-1:0];
  assign read_slot[SWEEP_PORT] = pointers_r.sweep;

  fv_ram_flop #(
      .DEPTH      (TRIGGER_DEPTH),
      .WIDTH      (TRIGGER_WORD_W),
      .READ_PORTS (READ_PORTS),
      .WRITE_PORTS(2)
  ) u_entries (
      .i_clk          (i_clk),
      .i_write        (write_enable),
      .i_write_address(write_slot),
      .i_wdata        (write_word),
      .i_read_address (read_slot),
      .o_rdata        (read_word)
  );

  // POINTER UPDATE
  always_comb begin
    pointers_nxt = pointers_r;
    if (entry_write) begin
      pointers_nxt.write = pointers_r.write + TRIGGER_PTR_W'(1);
    end
    if (head_pop) begin
      pointers_nxt.builder = pointers_r.builder + TRIGGER_PTR_W'(1);
    end
    pointers_nxt.sweep = pointers_r.sweep + TRIGGER_SLOT_W'(1);
  end

  // HEAD
  // The head word is read at the registered builder pointer, so neither the pop nor the writes
  // of the cycle reach the array multiplexer. Its valid bit is formed in the same cycle. A new
  // entry therefore shows a cycle after its write, and a sweep write-back to the head slot a
  // cycle late, which changes nothing because the head decodes the old word alike.
  trigger_word_t                      head_word_r;
  logic                               head_valid_r;
  logic          [TRIGGER_SLOT_W-1:0] head_slot_r;

  always_ff @(posedge i_clk) begin
    head_word_r <= read_word[HEAD_PORT];
    head_slot_r <= pointers_r.builder[TRIGGER_SLOT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= (unpopped != '0) && !head_pop;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head_slot = head_slot_r;
  assign o_head_word = head_word_r;
  assign o_write_pointer = pointers_r.write;

  // SWEEP PIPELINE AND UNCORRECTABLE BOOKKEEPING
  // An uncorrectable entry is counted once per filling, by the first sweep visit or else when
  // the builder pops it. Writing the slot again clears the flag.
  logic [TRIGGER_SLOT_W-1:0] popped_slot;
  logic                      sweep_count;
  logic                      pop_count;

  assign popped_slot = pointers_r.builder[TRIGGER_SLOT_W-1:0];
  assign sweep_count = sweep_live && sweep_uncorrectable && !counted_r[sweep_slot_r];
  assign pop_count = head_pop && i_pop_uncorrectable && !counted_r[popped_slot]
      && !(sweep_count && (sweep_slot_r == popped_slot));

  always_ff @(posedge i_clk) begin
    sweep_word_r   <= read_word[SWEEP_PORT];
    sweep_slot_r   <= pointers_r.sweep;
    repair_entry_r <= sweep_fixed;
    repair_slot_r  <= sweep_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_occupied_r <= 1'b0;
      repair_r         <= 1'b0;
      counted_r        <= '0;
    end else begin
      sweep_occupied_r <= slot_occupied(pointers_r.write, pointers_r.builder, pointers_r.sweep);
      repair_r         <= sweep_repair;
      if (sweep_live && sweep_uncorrectable) begin
        counted_r[sweep_slot_r] <= 1'b1;
      end
      if (pop_count) begin
        counted_r[popped_slot] <= 1'b1;
      end
      if (entry_write) begin
        counted_r[pointers_r.write[TRIGGER_SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  assign o_entry_corrected = sweep_live && sweep_corrected;
  assign o_entry_uncorrectable = 2'(sweep_count) + 2'(pop_count);

  // BUSY
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (unpopped >= BUSY_LEVEL) || (engine_busy != '0) || (i_ring_low != '0);
    end
  end

  assign o_busy = busy_r;

  // STATUS
  assign o_entry_write = entry_write;
  assign o_entry_slot = pointers_r.write[TRIGGER_SLOT_W-1:0];
  assign o_overflow_trigger = record_absorb;
  assign o_mismatch = |mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Entries taken, by the builder or by an engine still behind it
  logic [TRIGGER_PTR_W-1:0] occupancy;

  always_comb begin
    occupancy = unpopped;
    for (int i = 0; i < ENGINE_READERS; i++) begin
      if (engine_lag[i] > occupancy) begin
        occupancy = engine_lag[i];
      end
    end
  end

  a_occupancy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= DEPTH);

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_write |-> entry_free);

  a_pop_only_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> (unpopped != '0));

  a_free_matches_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_free == (occupancy != DEPTH));

  // Entries held and slots refilled behind the sweep, from the entry writes and pops alone
  logic [TRIGGER_DEPTH-1:0] entry_held_r;
  logic                     refilled_read_r;
  logic                     refilled_repair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_held_r      <= '0;
      refilled_read_r   <= 1'b0;
      refilled_repair_r <= 1'b0;
    end else begin
      if (head_pop) begin
        entry_held_r[popped_slot] <= 1'b0;
      end
      if (entry_write) begin
        entry_held_r[o_entry_slot] <= 1'b1;
      end
      refilled_read_r   <= entry_write && (o_entry_slot == pointers_r.sweep);
      refilled_repair_r <= refilled_read_r || (entry_write && (o_entry_slot == sweep_slot_r));
    end
  end

  // A write-back goes to a held entry that was not written again since the sweep read it.
  a_sweep_writes_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_write |-> (entry_held_r[repair_slot_r] && !refilled_repair_r));

  a_record_only_when_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (record_absorb && !record_waiting) |-> !entry_free);

  a_busy_when_nearly_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (occupancy >= BUSY_LEVEL) |=> o_busy);

  // Every engine reads a taken entry or waits at the write pointer, and no entry is written
  // over while an engine is on it.
  for (genvar i = 0; i < ENGINE_READERS; i++) begin : g_engine_check
    a_engine_within_fifo :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_lag[i] <= DEPTH);

    a_engine_slot_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        entry_write |-> (i_engine_pointer[i] != (pointers_r.write ^ DEPTH)));
  end

  a_trigger_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_trigger_valid));
`endif

endmodule
