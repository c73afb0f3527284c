// Proof wrapper for one quadrant engine feeding its event FIFO under credits.
module formal_credits
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input timebase_t                           i_timebase,
    input logic                                i_accepted,
    input logic            [        TAG_W-1:0] i_accepted_tag,
    input logic                                i_accepting,
    input logic            [TRIGGER_PTR_W-1:0] i_fifo_write_pointer,
    input trigger_word_t                       i_fifo_word,
    input logic                                i_lookup_done,
    input index_response_t                     i_lookup_response,
    input logic            [   RING_PTR_W-1:0] i_write_pointer,
    input logic            [   RING_PTR_W-1:0] i_retire_pointer,
    input logic            [        TAG_W-1:0] i_retire_crossing,
    input logic                                i_read_ready,
    input hit_codeword_t                       i_read_data,
    input loss_range_t     [  LOSS_RANGES-1:0] i_drop_ranges,
    input loss_range_t     [  LOSS_RANGES-1:0] i_late_ranges,
    input logic                                i_pop,
    input logic                                i_watch
);

  localparam logic [EVENT_CREDIT_W-1:0] DEPTH = EVENT_CREDIT_W'(EVENT_DEPTH);

  // ENGINE
  logic        [ TRIGGER_PTR_W-1:0] fifo_pointer;
  logic                             lookup_request;
  logic        [         TAG_W-1:0] lookup_tag;
  logic                             read_valid;
  logic        [   RING_ADDR_W-1:0] read_address;
  logic                             read_data_valid;
  logic                             hold_valid;
  logic        [         TAG_W-1:0] hold_tag;
  logic                             event_valid;
  event_word_t                      event_word;
  logic                             event_pop;
  logic                             marker_expired;
  logic        [TRIGGER_SLOT_W-1:0] marker_slot;
  logic                             hit_corrected;
  logic                             hit_uncorrectable;
  logic                             engine_mismatch;

  fv_quadrant_engine u_engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rst_tmr_n         ({TMR_COPIES{i_rst_n}}),
      .i_run               (i_rst_n),
      .i_timebase          (i_timebase),
      .i_accepted          (i_accepted),
      .i_accepted_tag      (i_accepted_tag),
      .i_accepting         (i_accepting),
      .i_fifo_write_pointer(i_fifo_write_pointer),
      .o_fifo_pointer      (fifo_pointer),
      .i_fifo_word         (i_fifo_word),
      .o_lookup_request    (lookup_request),
      .o_lookup_tag        (lookup_tag),
      .i_lookup_done       (i_lookup_done),
      .i_lookup_response   (i_lookup_response),
      .i_write_pointer     (i_write_pointer),
      .i_retire_pointer    (i_retire_pointer),
      .i_retire_crossing   (i_retire_crossing),
      .o_read_valid        (read_valid),
      .o_read_address      (read_address),
      .i_read_ready        (i_read_ready),
      .i_read_data_valid   (read_data_valid),
      .i_read_data         (i_read_data),
      .i_drop_ranges       (i_drop_ranges),
      .i_late_ranges       (i_late_ranges),
      .o_hold_valid        (hold_valid),
      .o_hold_tag          (hold_tag),
      .o_event_valid       (event_valid),
      .o_event_word        (event_word),
      .i_event_pop         (event_pop),
      .o_marker_expired    (marker_expired),
      .o_marker_slot       (marker_slot),
      .o_hit_corrected     (hit_corrected),
      .o_hit_uncorrectable (hit_uncorrectable),
      .o_mismatch          (engine_mismatch)
  );

  // EVENT FIFO AND CREDIT RETURN
  // The credit goes back a cycle after the pop, through a triplicated register as in the builder.
  event_word_t head;
  logic        empty;
  logic        fifo_mismatch;
  logic        pop_mismatch;

  fv_event_fifo u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rst_tmr_n({TMR_COPIES{i_rst_n}}),
      .i_write    (event_valid),
      .i_wdata    (event_word),
      .i_pop      (i_pop),
      .o_head     (head),
      .o_empty    (empty),
      .o_mismatch (fifo_mismatch)
  );

  fv_tmr_reg #(
      .WIDTH(1)
  ) u_event_pop (
      .i_clk     (i_clk),
      .i_rst_n   ({TMR_COPIES{i_rst_n}}),
      .i_d       (i_pop),
      .o_q       (event_pop),
      .o_mismatch(pop_mismatch)
  );

  // RING READ RETURN
  // An accepted read returns its word two cycles later.
  logic accept;
  logic accepted_r;
  logic returning_r;

  assign accept = read_valid && i_read_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r  <= 1'b0;
      returning_r <= 1'b0;
    end else begin
      accepted_r  <= accept;
      returning_r <= accepted_r;
    end
  end

  assign read_data_valid = returning_r;

  // ENVIRONMENT
  // Lookups are answered only while requested, and the reader pops only a word that is there.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_lookup_done || lookup_request);
    assume (!i_pop || !empty);
  end

  // WORDS HOLDING A CREDIT
  // A credit is out for a read on the port, a read in flight, a word on its way into the FIFO,
  // a word in the FIFO and a pop whose credit has not come back yet.
  localparam int SUM_W = EVENT_CREDIT_W + 2;

  logic [EVENT_CREDIT_W-1:0] fifo_count;
  logic [EVENT_CREDIT_W-1:0] in_flight;
  logic [         SUM_W-1:0] credits_out;

  assign fifo_count = u_fifo.pointers_r.write_pointer - u_fifo.pointers_r.read_pointer;
  assign in_flight = EVENT_CREDIT_W'(u_engine.search_r.in_flight);
  assign credits_out = SUM_W'(u_engine.search_r.read_valid) + SUM_W'(in_flight)
      + SUM_W'(event_valid) + SUM_W'(fifo_count) + SUM_W'(event_pop);

  // WATCHED WORD
  // One word written to the FIFO, chosen freely, must leave it unchanged and exactly once.
  logic                             watch_start;
  logic                             watch_leaves;
  logic                             watching_r;
  logic        [EVENT_CREDIT_W-1:0] ahead_r;
  event_word_t                      watched_r;
  event_word_t                      watched_stored;
  event_word_t                      head_stored;

  assign watch_start = i_watch && event_valid && !watching_r;
  assign watch_leaves = watching_r && i_pop && (ahead_r == '0);
  assign watched_stored = u_fifo.u_storage.memory[EVENT_PTR_W'(u_fifo.pointers_r.read_pointer
      + ahead_r)];
  assign head_stored = u_fifo.u_storage.memory[EVENT_PTR_W'(u_fifo.pointers_r.read_pointer)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
    end else if (watch_start) begin
      watching_r <= 1'b1;
      ahead_r    <= fifo_count - EVENT_CREDIT_W'(i_pop);
      watched_r  <= event_word;
    end else if (watch_leaves) begin
      watching_r <= 1'b0;
    end else if (watching_r && i_pop) begin
      ahead_r <= ahead_r - EVENT_CREDIT_W'(1);
    end
  end

  // CREDIT AND WORD PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_engine.credits_r <= DEPTH);
      assert (SUM_W'(u_engine.credits_r) + credits_out == SUM_W'(DEPTH));
      assert (in_flight == EVENT_CREDIT_W'(accepted_r) + EVENT_CREDIT_W'(returning_r)
              + EVENT_CREDIT_W'(u_engine.u_filter.data_valid_r));
      assert (!(event_valid && u_fifo.full));
      assert (!(u_engine.search_r.read_valid || (in_flight != '0))
              || (u_engine.control_r.state == ENGINE_READ));
      assert (!(u_engine.marker_write && u_engine.u_filter.data_valid_r));
      assert (empty || (head == head_stored));
      if (watching_r) begin
        assert (ahead_r < fifo_count);
        assert (watched_stored == watched_r);
      end
      if (watch_leaves) begin
        assert (head == watched_r);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (watch_leaves && (fifo_count > EVENT_CREDIT_W'(1)));
      cover (event_pop && u_engine.marker_write);
    end
  end

endmodule
