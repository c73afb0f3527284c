// Proof wrapper for the event list of the event store, with a free item stream and reader.
module formal_event_list
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter int LIST_DEPTH = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_item_valid,
    input item_t                    i_item,
    input logic                     i_read_valid,
    input logic  [STORE_ADDR_W-1:0] i_read_address,
    input logic                     i_head_pop,
    input logic                     i_release,
    input logic  [ STORE_PTR_W-1:0] i_release_words,
    input logic                     i_reader_idle,
    input logic                     i_watch
);

  localparam int LIST_PTR_W = $clog2(LIST_DEPTH) + 1;
  localparam int SLOT_W = LIST_PTR_W - 1;
  localparam logic [1:0] EVENT_NONE = 2'd0;  // event states as the store encodes them
  localparam logic [1:0] EVENT_UNUSED = 2'd3;

  logic                              tap_valid;
  item_kind_e                        tap_kind;
  corrected_hit_t                    tap_hit;
  settings_t                         tap_settings;
  logic                              read_ready;
  logic                              response_valid;
  store_response_t                   response;
  logic                              head_valid;
  boundary_head_t                    head;
  logic            [STORE_PTR_W-1:0] level;
  logic                              count_dropped;
  logic                              count_truncated;
  logic                              count_run_overflow;
  logic                              count_store_error;
  logic                              count_cal_fallback;
  logic                              mismatch;

  fv_event_store #(
      .LIST_DEPTH(LIST_DEPTH)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rst_tmr_n         ({TMR_COPIES{i_rst_n}}),
      .i_item_valid        (i_item_valid),
      .i_item              (i_item),
      .o_tap_valid         (tap_valid),
      .o_tap_kind          (tap_kind),
      .o_tap_hit           (tap_hit),
      .o_tap_settings      (tap_settings),
      .i_read_valid        (i_read_valid),
      .i_read_address      (i_read_address),
      .o_read_ready        (read_ready),
      .o_response_valid    (response_valid),
      .o_response          (response),
      .o_head_valid        (head_valid),
      .o_head              (head),
      .i_head_pop          (i_head_pop),
      .i_release           (i_release),
      .i_release_words     (i_release_words),
      .i_reader_idle       (i_reader_idle),
      .o_level             (level),
      .o_count_dropped     (count_dropped),
      .o_count_truncated   (count_truncated),
      .o_count_run_overflow(count_run_overflow),
      .o_count_store_error (count_store_error),
      .o_count_cal_fallback(count_cal_fallback),
      .o_mismatch          (mismatch)
  );

  // ENVIRONMENT
  // Items follow the corrector's order: a start outside an event, everything else inside one.
  // The reader pops only a shown head and releases at most the committed words.
  logic started_r = 1'b0;
  logic in_event_r;
  logic [STORE_PTR_W-1:0] committed_used;

  assign committed_used = u_dut.control_r.committed_pointer - u_dut.control_r.free_pointer;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      in_event_r <= 1'b0;
    end else if (i_item_valid) begin
      in_event_r <= (i_item.kind == ITEM_START) || (i_item.kind == ITEM_HIT);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_item_valid) begin
      assume ((i_item.kind == ITEM_START) == !in_event_r);
    end
    assume (!i_head_pop || head_valid);
    assume (!i_release || u_dut.recover || (i_release_words <= committed_used));
  end

  // POINTERS FROM THE TAP
  logic tap_start;
  logic tap_hit_written;
  logic tap_end;
  logic tap_discard;
  logic [STORE_PTR_W-1:0] open_r;
  logic [STORE_PTR_W-1:0] committed_r;

  assign tap_start = tap_valid && (tap_kind == ITEM_START);
  assign tap_hit_written = tap_valid && (tap_kind == ITEM_HIT);
  assign tap_end = tap_valid && (tap_kind == ITEM_END);
  assign tap_discard = tap_valid && (tap_kind == ITEM_DISCARD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      committed_r <= '0;
    end else if (tap_discard) begin
      open_r <= committed_r;
    end else if (tap_end) begin
      open_r      <= open_r + 1'b1;
      committed_r <= open_r + 1'b1;
    end else if (tap_start || tap_hit_written) begin
      open_r <= open_r + 1'b1;
    end
  end

  // LIST ENTRIES
  // Committed events and placed runs, less the pops.
  logic                  pop;
  logic [LIST_PTR_W-1:0] entries_r;
  logic [LIST_PTR_W-1:0] list_used;

  assign pop = i_head_pop && head_valid;
  assign list_used = u_dut.u_list.used;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
    end else begin
      entries_r <= entries_r + LIST_PTR_W'(tap_end) + LIST_PTR_W'(u_dut.place_run)
          - LIST_PTR_W'(pop);
    end
  end

  // WATCHED EVENT
  // One admitted event, chosen freely, is followed from its start word to its pop or rollback.
  typedef enum logic [2:0] {
    WATCH_IDLE     = 3'd0,
    WATCH_OPEN     = 3'd1,
    WATCH_LISTED   = 3'd2,
    WATCH_ROLLED   = 3'd3,
    WATCH_RELEASED = 3'd4
  } watch_state_e;

  watch_state_e                       watch_state_r;
  logic         [   STORE_ADDR_W-1:0] watch_start_r;
  logic         [    STORE_PTR_W-1:0] watch_words_r;
  logic         [     LIST_PTR_W-1:0] watch_ahead_r;
  logic                               watch_behind_r;  // listed behind another entry
  logic                               watch_leaves;
  boundary_t                          watched_data;
  logic         [BOUNDARY_CODE_W-1:0] watched_code;
  logic         [BOUNDARY_CODE_W-1:0] watched_code_expected;
  logic         [         SLOT_W-1:0] watched_slot;

  assign watch_leaves = (watch_state_r == WATCH_LISTED) && pop && (watch_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_state_r  <= WATCH_IDLE;
      watch_behind_r <= 1'b0;
    end else begin
      case (watch_state_r)
        WATCH_IDLE: begin
          if (i_watch && tap_start) begin
            watch_state_r <= WATCH_OPEN;
            watch_start_r <= open_r[STORE_ADDR_W-1:0];
            watch_words_r <= STORE_PTR_W'(1);
          end
        end
        WATCH_OPEN: begin
          if (tap_hit_written) begin
            watch_words_r <= watch_words_r + 1'b1;
          end else if (tap_end) begin
            watch_state_r  <= WATCH_LISTED;
            watch_words_r  <= watch_words_r + 1'b1;
            watch_ahead_r  <= entries_r - LIST_PTR_W'(pop);
            watch_behind_r <= (entries_r - LIST_PTR_W'(pop)) != '0;
          end else if (tap_discard) begin
            watch_state_r <= WATCH_ROLLED;
          end
        end
        WATCH_LISTED: begin
          if (watch_leaves) begin
            watch_state_r <= WATCH_RELEASED;
          end else if (pop) begin
            watch_ahead_r <= watch_ahead_r - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign watched_slot = SLOT_W'(u_dut.u_list.pointers_r.read + watch_ahead_r);
  assign watched_data = u_dut.u_list.boundary_slot_r[watched_slot].data;
  assign watched_code = u_dut.u_list.boundary_slot_r[watched_slot].code;

  fv_secded_enc #(
      .DATA_W(BOUNDARY_DATA_W)
  ) u_watched_code (
      .i_data(watched_data),
      .o_code(watched_code_expected)
  );

  // HELPER INVARIANTS
  // The store keeps room for the entry of the open event and of a waiting run, and the head
  // register is valid only over a filled list.
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_dut.control_r.open_pointer == open_r);
      assert (u_dut.control_r.committed_pointer == committed_r);
      assert (u_dut.stored_open || (open_r == committed_r));
      assert (u_dut.control_r.event_state != EVENT_UNUSED);
      if (u_dut.control_r.item_valid) begin
        assert (in_event_r == ((u_dut.control_r.item_kind == ITEM_START)
                               || (u_dut.control_r.item_kind == ITEM_HIT)));
        assert ((u_dut.control_r.item_kind == ITEM_START) == (u_dut.control_r.event_state == EVENT_NONE));
      end else begin
        assert (in_event_r == (u_dut.control_r.event_state != EVENT_NONE));
      end
      assert (!u_dut.stored_open || (u_dut.free_entries > BOUNDARY_PTR_W'(u_dut.run_waiting)));
      assert (!u_dut.u_list.pointers_r.head_valid || (list_used != '0));
      if (watch_state_r == WATCH_OPEN) begin
        assert (u_dut.stored_open);
        assert (watch_start_r == committed_r[STORE_ADDR_W-1:0]);
        assert (watch_words_r == (open_r - committed_r));
      end
      if (watch_state_r == WATCH_LISTED) begin
        assert (!watched_data.run);
        assert (watched_data.body.event_entry.start == watch_start_r);
        assert (watched_data.body.event_entry.words == watch_words_r);
        assert (watched_code == watched_code_expected);
      end
    end
  end

  // LIST PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (entries_r == list_used);
      assert (list_used <= LIST_PTR_W'(LIST_DEPTH));
      assert (!head_valid || (entries_r != '0));
      if (watch_state_r == WATCH_LISTED) begin
        assert (watch_ahead_r < entries_r);
        if (head_valid && (watch_ahead_r == '0)) begin
          assert (!head.uncorrectable);
          assert (!head.entry.run);
          assert (head.entry.body.event_entry.start == watch_start_r);
          assert (head.entry.body.event_entry.words == watch_words_r);
        end
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (watch_leaves && watch_behind_r);
      cover (list_used == LIST_PTR_W'(LIST_DEPTH));
      cover ((watch_state_r == WATCH_ROLLED) && pop && !head.entry.run
             && (head.entry.body.event_entry.start == watch_start_r));
      cover (pop && head.entry.run);
    end
  end

endmodule
