// Event store of the cluster engine: SRAM FIFO of event words, admission and event list.
module fv_event_store
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter int LIST_DEPTH = BOUNDARY_DEPTH
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                           [  TMR_COPIES-1:0] i_rst_tmr_n,
    // items from the corrector
    input  logic                                              i_item_valid,
    input  item_t                                             i_item,
    // tap of the words written
    output logic                                              o_tap_valid,
    output item_kind_e                                        o_tap_kind,
    output fv_cluster_pkg::corrected_hit_t                    o_tap_hit,
    output settings_t                                         o_tap_settings,
    // reads
    input  logic                                              i_read_valid,
    input  logic                           [STORE_ADDR_W-1:0] i_read_address,
    output logic                                              o_read_ready,
    output logic                                              o_response_valid,
    output store_response_t                                   o_response,
    // event list
    output logic                                              o_head_valid,
    output boundary_head_t                                    o_head,
    input  logic                                              i_head_pop,
    input  logic                                              i_release,
    input  logic                           [ STORE_PTR_W-1:0] i_release_words,
    input  logic                                              i_reader_idle,
    // status
    output logic                           [ STORE_PTR_W-1:0] o_level,
    output logic                                              o_count_dropped,
    output logic                                              o_count_truncated,
    output logic                                              o_count_run_overflow,
    output logic                                              o_count_store_error,
    output logic                                              o_count_cal_fallback,
    output logic                                              o_mismatch
);

  localparam logic [STORE_PTR_W-1:0] ROOM_LIMIT = STORE_PTR_W'(STORE_DEPTH - 2);

  typedef enum logic [1:0] {
    EVENT_NONE    = 2'd0,
    EVENT_STORED  = 2'd1,
    EVENT_DROPPED = 2'd2
  } event_state_e;

  typedef struct packed {
    logic                          item_valid;         // item in the write stage
    item_kind_e                    item_kind;
    logic [STORE_PTR_W-1:0]        open_pointer;
    logic [STORE_PTR_W-1:0]        committed_pointer;
    logic [STORE_PTR_W-1:0]        free_pointer;
    event_state_e                  event_state;
    logic                          truncated;
    logic                          singles;
    logic [TIME_CUT_W-1:0]         time_cut;
    logic [L1ID_W-1:0]             l1id;
    logic [STORE_READ_LATENCY-1:0] read_stage;         // read pipeline, SRAM output first
  } control_t;

  localparam control_t CONTROL_RESET = '{
      item_valid: 1'b0,
      item_kind: ITEM_START,
      open_pointer: '0,
      committed_pointer: '0,
      free_pointer: '0,
      event_state: EVENT_NONE,
      truncated: 1'b0,
      singles: 1'b0,
      time_cut: '0,
      l1id: '0,
      read_stage: '0
  };

  control_t                             control_r;
  control_t                             control_nxt;
  logic            [               2:0] mismatch;
  // The kind of the registered item is read from the triplicated copy.
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                                item_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // write stage
  logic            [   STORE_PTR_W-1:0] used;
  logic                                 word_room;
  logic                                 list_room;
  logic                                 start;
  logic                                 hit;
  logic                                 finish;
  logic                                 discard;
  logic                                 stored_open;
  logic                                 dropped_open;
  logic                                 admit;
  logic                                 store_hit;
  logic                                 cut_hit;
  logic                                 write_end;
  logic                                 drop_end;
  logic                                 rollback;
  logic                                 write;
  store_end_t                           end_body;
  store_data_t                          write_data;
  logic            [  STORE_CODE_W-1:0] write_code;
  store_word_t                          write_word;

  // event list and run
  logic            [BOUNDARY_PTR_W-1:0] free_entries;
  logic                                 list_empty;
  logic                                 run_waiting;
  logic                                 place_run;
  logic                                 run_lost;
  logic                                 overflow_flag;
  run_boundary_t                        run_entry;
  boundary_t                            push_entry;
  logic                                 recover;

  // reads
  logic                                 read_take;
  logic                                 memory_enable;
  logic            [  STORE_ADDR_W-1:0] memory_address;
  store_word_t                          memory_rdata;
  store_word_t                          rdata_r;
  store_data_t                          checked_data;
  logic                                 checked_corrected;
  logic                                 checked_uncorrectable;
  store_response_t                      response_r;

  // counters
  logic                                 response_error;
  logic                                 pop_error;
  logic            [               1:0] error_backlog_r;
  logic            [               2:0] error_total;
  logic                                 count_dropped_r;
  logic                                 count_truncated_r;
  logic                                 count_run_overflow_r;
  logic                                 count_store_error_r;
  logic                                 count_cal_fallback_r;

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

  // ITEM STAGE
  // Items are registered first, so the write decision and the read grant start at flops.
  always_ff @(posedge i_clk) begin
    if (i_item_valid) begin
      item_r <= i_item;
    end
  end

  // SPACE
  assign used = control_r.open_pointer - control_r.free_pointer;
  assign word_room = (used <= ROOM_LIMIT);
  assign list_room = (free_entries > BOUNDARY_PTR_W'(run_waiting));

  // WRITE DECISION
  assign start = control_r.item_valid && (control_r.item_kind == ITEM_START);
  assign hit = control_r.item_valid && (control_r.item_kind == ITEM_HIT);
  assign finish = control_r.item_valid && (control_r.item_kind == ITEM_END);
  assign discard = control_r.item_valid && (control_r.item_kind == ITEM_DISCARD);
  assign stored_open = (control_r.event_state == EVENT_STORED);
  assign dropped_open = (control_r.event_state == EVENT_DROPPED);

  assign admit = start && word_room && list_room;
  assign store_hit = hit && stored_open && word_room;
  assign cut_hit = hit && stored_open && !word_room;
  assign write_end = finish && stored_open;
  assign drop_end = finish && dropped_open;
  assign rollback = discard && stored_open;
  assign write = admit || store_hit || write_end;

  // WORD
  always_comb begin
    end_body             = '0;
    end_body.truncated   = control_r.truncated;
    end_body.roc_status  = item_r.payload.finish.finish.roc_status;
    end_body.hit_count   = item_r.payload.finish.finish.hit_count;
    end_body.input_error = item_r.payload.finish.finish.input_error;
  end

  always_comb begin
    write_data = '0;
    case (control_r.item_kind)
      ITEM_START: begin
        write_data.kind = WORD_START;
        write_data.body = STORE_BODY_W'(item_r.payload.start.header);
      end
      ITEM_HIT: begin
        write_data.kind = WORD_HIT;
        write_data.body = STORE_BODY_W'(item_r.payload.hit.hit);
      end
      default: begin
        write_data.kind = WORD_END;
        write_data.body = STORE_BODY_W'(end_body);
      end
    endcase
  end

  fv_secded_enc #(
      .DATA_W(STORE_DATA_W)
  ) u_encode (
      .i_data(write_data),
      .o_code(write_code)
  );

  assign write_word = '{data: write_data, code: write_code};

  // TAP
  assign o_tap_valid = admit || store_hit || write_end || rollback;
  assign o_tap_kind = control_r.item_kind;
  assign o_tap_hit = item_r.payload.hit.hit;
  assign o_tap_settings = item_r.payload.start.settings;

  // MEMORY PORT
  // A write owns the port in its cycle, and a read is granted only in the others. The macro is
  // left alone during reset, when the control state may not be known yet.
  assign o_read_ready = !write;
  assign read_take = i_read_valid && !write;
  assign memory_enable = i_rst_n && (write || read_take);
  assign memory_address = write ? control_r.open_pointer[STORE_ADDR_W-1:0] : i_read_address;

  fv_sram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WORD_W)
  ) u_memory (
      .i_clk    (i_clk),
      .i_enable (memory_enable),
      .i_write  (write),
      .i_address(memory_address),
      .i_wdata  (write_word),
      .o_rdata  (memory_rdata)
  );

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (control_r.read_stage[0]) begin
      rdata_r <= memory_rdata;
    end
  end

  fv_secded_dec #(
      .DATA_W(STORE_DATA_W)
  ) u_check (
      .i_data         (rdata_r.data),
      .i_code         (rdata_r.code),
      .o_data         (checked_data),
      .o_corrected    (checked_corrected),
      .o_uncorrectable(checked_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    if (control_r.read_stage[1]) begin
      response_r <= '{
          data: checked_data,
          corrected: checked_corrected,
          uncorrectable: checked_uncorrectable
      };
    end
  end

  assign o_response_valid = control_r.read_stage[STORE_READ_LATENCY-1];
  assign o_response = response_r;

  // EVENT LIST
  // A waiting run goes to the list outside END cycles, so an END of a dropped event always finds
  // the run in place and an END of a stored event never meets the run's push.
  assign place_run = run_waiting && !finish && (free_entries != '0);

  always_comb begin
    push_entry = '0;
    if (write_end) begin
      push_entry.run = 1'b0;
      push_entry.body.event_entry.start = control_r.committed_pointer[STORE_ADDR_W-1:0];
      push_entry.body.event_entry.words       = control_r.open_pointer
          - control_r.committed_pointer + STORE_PTR_W'(1);
      push_entry.body.event_entry.singles = control_r.singles;
      push_entry.body.event_entry.time_cut = control_r.time_cut;
      push_entry.body.event_entry.run_overflow = overflow_flag;
    end else begin
      push_entry.run            = 1'b1;
      push_entry.body.run_entry = run_entry;
    end
  end

  fv_event_list #(
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rst_tmr_n   (i_rst_tmr_n),
      .i_push        (write_end || place_run),
      .i_push_entry  (push_entry),
      .o_free_entries(free_entries),
      .o_empty       (list_empty),
      .o_head_valid  (o_head_valid),
      .o_head        (o_head),
      .i_pop         (i_head_pop),
      .o_mismatch    (mismatch[1])
  );

  fv_dropped_run u_run (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rst_tmr_n    (i_rst_tmr_n),
      .i_drop         (drop_end),
      .i_l1id         (control_r.l1id),
      .i_roc_status   (item_r.payload.finish.finish.roc_status),
      .i_place        (place_run),
      .i_flag_taken   (write_end),
      .o_waiting      (run_waiting),
      .o_entry        (run_entry),
      .o_overflow_flag(overflow_flag),
      .o_lost         (run_lost),
      .o_mismatch     (mismatch[2])
  );

  // NEXT CONTROL
  // With the list empty and the reader idle every committed word is free, which also returns the
  // words of an entry that was lost to an uncorrectable error.
  assign recover = list_empty && i_reader_idle;

  always_comb begin
    control_nxt = control_r;

    control_nxt.item_valid = i_item_valid;
    if (i_item_valid) begin
      control_nxt.item_kind = i_item.kind;
    end

    if (write) begin
      control_nxt.open_pointer = control_r.open_pointer + STORE_PTR_W'(1);
    end
    if (rollback) begin
      control_nxt.open_pointer = control_r.committed_pointer;
    end
    if (write_end) begin
      control_nxt.committed_pointer = control_r.open_pointer + STORE_PTR_W'(1);
    end

    if (recover) begin
      control_nxt.free_pointer = control_r.committed_pointer;
    end else if (i_release) begin
      control_nxt.free_pointer = control_r.free_pointer + i_release_words;
    end

    if (start) begin
      control_nxt.event_state = admit ? EVENT_STORED : EVENT_DROPPED;
      control_nxt.truncated   = 1'b0;
      control_nxt.singles     = item_r.payload.start.settings.singles;
      control_nxt.time_cut    = item_r.payload.start.settings.time_cut;
      control_nxt.l1id        = item_r.payload.start.header.l1id;
    end
    if (cut_hit) begin
      control_nxt.truncated = 1'b1;
    end
    if (finish || discard) begin
      control_nxt.event_state = EVENT_NONE;
    end

    control_nxt.read_stage = {control_r.read_stage[STORE_READ_LATENCY-2:0], read_take};
  end

  assign o_level = used;
  assign o_mismatch = |mismatch;

  // COUNTER STEPS
  // An uncorrectable response and an uncorrectable head popped in one cycle are two steps, so
  // the second waits in a small backlog.
  assign response_error = o_response_valid && o_response.uncorrectable;
  assign pop_error = i_head_pop && o_head_valid && o_head.uncorrectable;
  assign error_total = 3'(error_backlog_r) + 3'(response_error) + 3'(pop_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_backlog_r      <= '0;
      count_dropped_r      <= 1'b0;
      count_truncated_r    <= 1'b0;
      count_run_overflow_r <= 1'b0;
      count_store_error_r  <= 1'b0;
      count_cal_fallback_r <= 1'b0;
    end else begin
      error_backlog_r      <= (error_total == '0) ? 2'd0
          : (error_total > 3'd4) ? 2'd3 : 2'(error_total - 3'd1);
      count_dropped_r <= drop_end;
      count_truncated_r <= write_end && control_r.truncated;
      count_run_overflow_r <= run_lost;
      count_store_error_r <= (error_total != '0);
      count_cal_fallback_r <= store_hit && item_r.payload.hit.hit.flags.cal_fallback;
    end
  end

  assign o_count_dropped = count_dropped_r;
  assign o_count_truncated = count_truncated_r;
  assign o_count_run_overflow = count_run_overflow_r;
  assign o_count_store_error = count_store_error_r;
  assign o_count_cal_fallback = count_cal_fallback_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [STORE_PTR_W-1:0] DEPTH = STORE_PTR_W'(STORE_DEPTH);
  logic [ STORE_PTR_W-1:0] committed_used;
  logic [STORE_ADDR_W-1:0] read_offset;

  assign committed_used = control_r.committed_pointer - control_r.free_pointer;
  assign read_offset = i_read_address - control_r.free_pointer[STORE_ADDR_W-1:0];

  a_write_within_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> (used < DEPTH));

  a_read_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_take |-> ({1'b0, read_offset} < used));

  a_pointers_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (committed_used <= used) && (used <= DEPTH));

  a_open_only_while_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stored_open |-> (control_r.open_pointer == control_r.committed_pointer));

  a_release_within_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release && !recover) |-> (i_release_words <= committed_used));

  a_end_finds_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_end |-> (free_entries != '0));

  a_response_after_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_take |-> ##STORE_READ_LATENCY o_response_valid);

  a_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_response_valid |-> $past(
      read_take, STORE_READ_LATENCY
  ));

  a_start_outside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (control_r.event_state == EVENT_NONE));

  a_items_inside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hit || finish || discard) |-> (control_r.event_state != EVENT_NONE));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      control_r.event_state inside {EVENT_NONE, EVENT_STORED, EVENT_DROPPED});

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_item_valid, i_read_valid, i_head_pop, i_release, i_reader_idle}
  ));
`endif

endmodule
