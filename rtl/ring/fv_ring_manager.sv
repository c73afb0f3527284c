// Ring buffer of one quadrant with crossing-based retirement and drop tracking.
module fv_ring_manager
  import fv_pkg::*;
  import fv_ring_pkg::*;
#(
    // The quadrant only names the ring in assertion messages.
    /* verilator lint_off UNUSEDPARAM */
    parameter int QUADRANT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic            [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic            [ TMR_COPIES-1:0] i_release_tmr_n,
    // The shared bundles carry more fields than the ring reads.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                         i_timebase,
    input  config_t                           i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [  LATENCY_W-1:0] i_latency,          // sampled with the last command
    input  logic                              i_write_valid,
    input  hit_codeword_t                     i_write_codeword,
    output logic            [ RING_PTR_W-1:0] o_write_pointer,
    output logic            [ RING_PTR_W-1:0] o_retire_pointer,
    output logic            [      TAG_W-1:0] o_retire_crossing,
    output logic                              o_retire_request,
    output logic            [      TAG_W-1:0] o_retire_tag,
    input  logic                              i_retire_done,
    // The collector counts corrected index words, so the flag is not read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  index_response_t                   i_retire_response,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_hold_valid,
    input  logic            [      TAG_W-1:0] i_hold_tag,
    input  logic                              i_guard_valid,
    input  logic            [      TAG_W-1:0] i_guard_tag,
    input  logic                              i_read_valid,
    input  logic            [RING_ADDR_W-1:0] i_read_address,
    output logic                              o_read_ready,
    output logic                              o_read_data_valid,
    output hit_codeword_t                     o_read_data,
    output loss_range_t     [LOSS_RANGES-1:0] o_drop_ranges,
    output logic                              o_ring_low,
    output count_steps_t                      o_count_steps
);

  localparam logic [RING_PTR_W-1:0] RING_SIZE = RING_PTR_W'(RING_DEPTH);
  localparam logic [TAG_W-1:0] FIXED_RETENTION = TAG_W'(READOUT_DELAY + 2);
  localparam logic [TAG_W-1:0] DELAY = TAG_W'(READOUT_DELAY);
  localparam logic [TAG_W-1:0] EXPIRY = TAG_W'(EXPIRY_AGE);
  localparam logic [TAG_W-1:0] RETENTION_MAX = TAG_W'(LATENCY_MAX + 2 * ((1 << WINDOW_W) - 1)
      + ((1 << LATE_BOUND_W) - 1) + READOUT_DELAY + 2);
  localparam int TMR_REGISTERS = 8;

  // OUT OF RESET
  logic run;

  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  // TRIPLICATED STATE
  logic             [   RING_PTR_W-1:0] write_pointer_r;
  logic             [   RING_PTR_W-1:0] write_pointer_nxt;
  logic                                 full_r;
  logic                                 full_nxt;
  logic             [   RING_PTR_W-1:0] retire_pointer_r;
  logic             [   RING_PTR_W-1:0] retire_pointer_nxt;
  retire_crossing_t                     crossing_r;
  retire_crossing_t                     crossing_nxt;
  retire_request_t                      request_r;
  retire_request_t                      request_nxt;
  retire_response_t                     response_r;
  retire_response_t                     response_nxt;
  read_stage_t                          read_stage_r;
  read_stage_t                          read_stage_nxt;
  logic             [        TAG_W-1:0] retention_r;
  logic             [        TAG_W-1:0] retention_nxt;
  logic             [TMR_REGISTERS-1:0] mismatch;

  fv_tmr_reg #(
      .WIDTH(RING_PTR_W + 1)
  ) u_write_pointer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       ({full_nxt, write_pointer_nxt}),
      .o_q       ({full_r, write_pointer_r}),
      .o_mismatch(mismatch[0])
  );

  fv_tmr_reg #(
      .WIDTH(RING_PTR_W)
  ) u_retire_pointer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (retire_pointer_nxt),
      .o_q       (retire_pointer_r),
      .o_mismatch(mismatch[1])
  );

  fv_tmr_reg #(
      .WIDTH($bits(retire_crossing_t))
  ) u_crossing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (crossing_nxt),
      .o_q       (crossing_r),
      .o_mismatch(mismatch[2])
  );

  fv_tmr_reg #(
      .WIDTH($bits(retire_request_t))
  ) u_request (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (request_nxt),
      .o_q       (request_r),
      .o_mismatch(mismatch[3])
  );

  fv_tmr_reg #(
      .WIDTH($bits(retire_response_t))
  ) u_response (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (response_nxt),
      .o_q       (response_r),
      .o_mismatch(mismatch[4])
  );

  fv_tmr_reg #(
      .WIDTH($bits(read_stage_t))
  ) u_read_stage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (read_stage_nxt),
      .o_q       (read_stage_r),
      .o_mismatch(mismatch[5])
  );

  // The largest retention out of reset keeps the first request behind every written crossing.
  fv_tmr_reg #(
      .WIDTH      (TAG_W),
      .RESET_VALUE(RETENTION_MAX)
  ) u_retention (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (retention_nxt),
      .o_q       (retention_r),
      .o_mismatch(mismatch[7])
  );

  // OCCUPANCY
  // The full flag is kept beside the write pointer, so that the write decision and the read
  // ready take no subtraction of the pointers.
  logic [RING_PTR_W-1:0] occupancy;
  logic                  ring_full;

  assign occupancy = write_pointer_r - retire_pointer_r;
  assign ring_full = full_r;

  // WRITE
  logic write_accept;
  logic write_drop;
  logic write_bank;

  assign write_accept = run && i_write_valid && !ring_full;
  assign write_drop = run && i_write_valid && ring_full;
  assign write_bank = write_pointer_r[0];
  assign write_pointer_nxt = write_pointer_r + RING_PTR_W'(write_accept);

  // READ
  logic read_bank;
  logic read_accept;

  assign read_bank = i_read_address[0];
  assign o_read_ready = run && !(write_accept && (write_bank == read_bank));
  assign read_accept = i_read_valid && o_read_ready;

  // BANKS
  logic [RING_WORD_W-1:0]                       write_word;
  logic [ RING_BANKS-1:0]                       bank_enable;
  logic [ RING_BANKS-1:0]                       bank_write;
  logic [ RING_BANKS-1:0]                       bank_read;
  logic [ RING_BANKS-1:0][RING_BANK_ADDR_W-1:0] bank_address;
  logic [ RING_BANKS-1:0][     RING_WORD_W-1:0] bank_rdata;

  assign write_word = {RING_PAD_W'(0), i_write_codeword};
  assign bank_write = {write_accept && write_bank, write_accept && !write_bank};
  assign bank_read  = {read_accept && read_bank, read_accept && !read_bank};

  for (genvar b = 0; b < RING_BANKS; b++) begin : g_bank
    assign bank_enable[b] = bank_write[b] || bank_read[b];
    assign bank_address[b] = bank_write[b] ? write_pointer_r[RING_ADDR_W-1:1]
        : i_read_address[RING_ADDR_W-1:1];

    fv_sram_sp #(
        .DEPTH(RING_BANK_DEPTH),
        .WIDTH(RING_WORD_W)
    ) u_sram (
        .i_clk    (i_clk),
        .i_enable (bank_enable[b]),
        .i_write  (bank_write[b]),
        .i_address(bank_address[b]),
        .i_wdata  (write_word),
        .o_rdata  (bank_rdata[b])
    );
  end

  // READ RETURN
  // The bank select is the only gate between the macro outputs and the data register, which
  // the 6.5 ns slow-corner access leaves room for.
  logic          [RING_WORD_W-1:0] return_word;
  hit_codeword_t                   read_data_r;
  logic          [ RING_PAD_W-1:0] unused_pad;

  assign read_stage_nxt.accepted = read_accept;
  assign read_stage_nxt.bank = read_accept && read_bank;
  assign read_stage_nxt.returning = read_stage_r.accepted;

  assign return_word = bank_rdata[read_stage_r.bank];
  assign unused_pad = return_word[RING_WORD_W-1:HIT_CODEWORD_W];

  always_ff @(posedge i_clk) begin
    if (read_stage_r.accepted) begin
      read_data_r <= return_word[HIT_CODEWORD_W-1:0];
    end
  end

  assign o_read_data_valid = read_stage_r.returning;
  assign o_read_data = read_data_r;

  // RETIRE TARGET
  // The retention takes LATENCY as the last command sampled it, through a register. A lowered
  // LATENCY therefore reaches the target no sooner than the matcher's guard of a trigger whose
  // command was sampled before the write.
  logic [TAG_W-1:0] hold_age;
  logic [TAG_W-1:0] guard_age;
  logic             hold_older;
  logic             guard_older;
  logic             guard_first;
  logic             hold_expired;
  logic [TAG_W-1:0] retire_target;

  assign retention_nxt = TAG_W'(i_latency) + TAG_W'(i_config.window_before)
      + TAG_W'(i_config.window_after) + TAG_W'(i_config.search_late_bound) + FIXED_RETENTION;
  assign hold_age = tag_age(i_timebase.tag, i_hold_tag);
  assign guard_age = tag_age(i_timebase.tag, i_guard_tag);
  assign hold_older = i_hold_valid && (hold_age > retention_r);
  assign guard_older = i_guard_valid && (guard_age > retention_r);
  assign guard_first = guard_older && !(hold_older && (hold_age > guard_age));

  // A hold or guard past the expiry age stops retirement at that age instead. Dropping it would
  // let retirement jump to the retention horizon and take the data of younger pending triggers.
  assign hold_expired = (i_hold_valid && (hold_age > EXPIRY))
      || (i_guard_valid && (guard_age > EXPIRY));

  always_comb begin
    if (hold_expired) begin
      retire_target = i_timebase.tag - EXPIRY;
    end else if (guard_first) begin
      retire_target = i_guard_tag;
    end else if (hold_older) begin
      retire_target = i_hold_tag;
    end else begin
      retire_target = i_timebase.tag - retention_r;
    end
  end

  // RETIRE REQUEST
  logic retire_done;

  assign retire_done = request_r.request && i_retire_done;
  assign request_nxt.request = 1'b1;
  assign request_nxt.tag = (!request_r.request || retire_done) ? retire_target : request_r.tag;

  assign o_retire_request = request_r.request;
  assign o_retire_tag = request_r.tag;

  // RETIRE RESPONSE
  // Outside its done pulse the index response shows decoded RAM words, unwritten ones among them.
  // The fields are loaded only with a done, and the pointer and error only from a written entry,
  // so that the copies hold no RAM contents that reset did not define. The crossing is compared
  // with the retire crossing on arrival, which no other move can change before it is applied.
  logic             response_written;
  logic [TAG_W-1:0] request_age;
  logic [TAG_W-1:0] crossing_age;

  assign response_written = retire_done && !i_retire_response.unwritten;
  assign response_nxt.valid = retire_done;
  assign response_nxt.error = response_written && i_retire_response.error;
  assign response_nxt.unwritten = retire_done && i_retire_response.unwritten;
  assign response_nxt.pointer = response_written ? i_retire_response.pointer : '0;
  assign response_nxt.tag = retire_done ? request_r.tag : '0;
  assign request_age = tag_age(i_timebase.tag, request_r.tag);
  assign crossing_age = tag_age(i_timebase.tag, crossing_r.tag);
  assign response_nxt.newer = retire_done && (!crossing_r.started || (request_age < crossing_age));

  // RETIRE MOVE
  // The pointer is compared as a distance behind the write pointer. The crossing moves forward
  // only, because the engines judge a window retired from it. A response for an older crossing
  // may still carry the retire pointer itself, when nothing was written in between.
  logic [RING_PTR_W-1:0] response_distance;
  logic                  response_usable;
  logic                  retire_move;

  assign response_distance = write_pointer_r - response_r.pointer;
  assign response_usable = response_r.valid && !response_r.error && !response_r.unwritten;
  assign retire_move = response_usable && (response_distance <= occupancy);

  assign retire_pointer_nxt = retire_move ? response_r.pointer : retire_pointer_r;
  assign crossing_nxt.started = crossing_r.started || retire_move;
  assign crossing_nxt.tag = (retire_move && response_r.newer) ? response_r.tag : crossing_r.tag;

  // NEXT FULL FLAG
  // The next occupancy is the distance behind the write pointer of the new retire pointer, plus
  // the write of this cycle. Both cases are compared in parallel and selected by the move.
  logic full_if_move;
  logic full_if_stay;

  assign full_if_move = (response_distance == RING_SIZE)
      || (write_accept && (response_distance == RING_SIZE - 1'b1));
  assign full_if_stay = ring_full || (write_accept && (occupancy == RING_SIZE - 1'b1));
  assign full_nxt = retire_move ? full_if_move : full_if_stay;

  // Until the first move the crossing reads D + 1 ahead of the tag. The leaving limit of both
  // tables then lies ahead of every range, and nothing leaves.
  assign o_retire_crossing = crossing_r.started ? crossing_r.tag : i_timebase.tag + DELAY + 1'b1;
  assign o_write_pointer = write_pointer_r;
  assign o_retire_pointer = retire_pointer_r;

  // DROPS
  logic             drop_valid_r;
  logic [TAG_W-1:0] drop_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
    end else begin
      drop_valid_r <= write_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_drop) begin
      drop_tag_r <= i_write_codeword.hit.tag;
    end
  end

  fv_range_table u_drop_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_tmr_n      (i_rst_tmr_n),
      .i_tag            (i_timebase.tag),
      .i_retire_crossing(o_retire_crossing),
      .i_apply          (1'b1),
      .i_loss_valid     (drop_valid_r),
      .i_loss_tag       (drop_tag_r),
      .o_ranges         (o_drop_ranges),
      .o_mismatch       (mismatch[6])
  );

  // STATUS
  logic [RING_PTR_W-1:0] free_entries;
  logic                  ring_low_r;
  logic                  mismatch_r;

  assign free_entries = RING_SIZE - occupancy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_low_r <= 1'b0;
      mismatch_r <= 1'b0;
    end else begin
      ring_low_r <= free_entries < i_config.ring_busy_free;
      mismatch_r <= |mismatch;
    end
  end

  assign o_ring_low = ring_low_r;

  always_comb begin
    o_count_steps = '0;
    o_count_steps[COUNT_DROPPED_HITS] = COUNT_STEP_W'(drop_valid_r);
    o_count_steps[COUNT_TMR_RING] = COUNT_STEP_W'(mismatch_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [RING_PTR_W-1:0] retire_step;
  logic [RING_PTR_W-1:0] write_step;
  logic [     TAG_W-1:0] target_age;
  logic [     TAG_W-1:0] next_crossing_age;

  assign retire_step = retire_pointer_nxt - retire_pointer_r;
  assign write_step = write_pointer_nxt - write_pointer_r;
  assign target_age = tag_age(i_timebase.tag, retire_target);
  assign next_crossing_age = tag_age(i_timebase.tag, crossing_nxt.tag);

  a_occupancy_bound :
  assert property (occupancy <= RING_SIZE)
  else $error("ring %0d: occupancy %0d", QUADRANT, occupancy);

  a_retire_within_ring :
  assert property (retire_step <= occupancy)
  else $error("ring %0d: retire pointer passes the write pointer", QUADRANT);

  a_write_steps_once :
  assert property (write_step <= RING_PTR_W'(1'b1));

  a_no_write_when_full :
  assert property (write_accept |-> !ring_full);

  a_full_flag :
  assert property (ring_full == (occupancy >= RING_SIZE))
  else $error("ring %0d: full flag %0d at occupancy %0d", QUADRANT, ring_full, occupancy);

  a_read_not_on_written_bank :
  assert property ((read_accept && write_accept) |-> (read_bank != write_bank));

  a_read_returns :
  assert property (read_accept |-> ##2 o_read_data_valid)
  else $error("ring %0d: accepted read not returned", QUADRANT);

  a_read_return_accepted :
  assert property (o_read_data_valid |-> $past(read_accept, 2));

  a_target_within_expiry :
  assert property (tag_age(i_timebase.tag, retire_target) <= EXPIRY);

  a_target_behind_guard :
  assert property ((i_guard_valid && !hold_expired) |-> (target_age >= guard_age));

  a_target_behind_hold :
  assert property ((i_hold_valid && !hold_expired) |-> (target_age >= hold_age));

  a_crossing_forward :
  assert property ((crossing_r.started && (crossing_nxt.tag != crossing_r.tag))
                   |-> (next_crossing_age < crossing_age));

  a_request_held :
  assert property ((o_retire_request && !i_retire_done) |=> o_retire_request);

  a_request_tag_held :
  assert property ((o_retire_request && !i_retire_done) |=> $stable(o_retire_tag));

  a_done_with_request :
  assert property (i_retire_done |-> o_retire_request);

  a_control_known :
  assert property (!$isunknown({o_read_data_valid, o_retire_request, o_count_steps}));

  a_ready_known :
  assert property (i_read_valid |-> !$isunknown(o_read_ready));

  a_pointers_known :
  assert property (!$isunknown({o_write_pointer, o_retire_pointer, o_ring_low}));

  a_inputs_known :
  assert property (!$isunknown({i_write_valid, i_read_valid, i_retire_done}));
`endif

endmodule
