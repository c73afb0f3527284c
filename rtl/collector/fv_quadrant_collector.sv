// Quadrant collector: column FIFOs, merge, tagged and encoded hit words, late reports and index.
module fv_quadrant_collector #(
    parameter int QUADRANT = 0
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                    [          fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                    [          fv_pkg::TMR_COPIES-1:0] i_release_tmr_n,
    input  fv_pkg::timebase_t                                          i_timebase,
    // Only the late bound is used here.
    // verilator lint_off UNUSEDSIGNAL
    input  fv_pkg::config_t                                            i_config,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    [fv_pkg::COLUMNS_PER_QUADRANT-1:0] i_column_valid,
    input  fv_pkg::column_hit_t     [fv_pkg::COLUMNS_PER_QUADRANT-1:0] i_column_hit,
    output logic                    [fv_pkg::COLUMNS_PER_QUADRANT-1:0] o_column_ready,
    input  logic                    [fv_pkg::COLUMNS_PER_QUADRANT-1:0] i_column_late,
    output logic                                                       o_write_valid,
    output fv_pkg::hit_codeword_t                                      o_write_codeword,
    input  logic                    [          fv_pkg::RING_PTR_W-1:0] i_write_pointer,
    output logic                                                       o_late_valid,
    output logic                    [               fv_pkg::TAG_W-1:0] o_late_tag,
    input  logic                                                       i_retire_request,
    input  logic                    [               fv_pkg::TAG_W-1:0] i_retire_tag,
    output logic                                                       o_retire_done,
    output fv_pkg::index_response_t                                    o_retire_response,
    input  logic                                                       i_lookup_request,
    input  logic                    [               fv_pkg::TAG_W-1:0] i_lookup_tag,
    output logic                                                       o_lookup_done,
    output fv_pkg::index_response_t                                    o_lookup_response,
    output fv_pkg::count_steps_t                                       o_count_steps
);

  import fv_pkg::*;

  localparam int FIFO_DEPTH = 4;
  localparam int LOCAL_W = $clog2(COLUMNS_PER_QUADRANT);
  localparam int FIRST_COLUMN = QUADRANT * COLUMNS_PER_QUADRANT;
  localparam int CONTROL_W = LOCAL_W + 3;

  // Only the assertions read the age limit.
  // verilator lint_off UNUSEDPARAM
  localparam int STAMP_AGE_LIMIT = 1 << (STAMP_W - 1);  // a merged hit is younger than this
  // verilator lint_on UNUSEDPARAM

  // Age of the write register's hit at the last cycle's tag
  typedef struct packed {
    logic ready;  // D or more
    logic due;    // D - 1, ready in a strobe cycle
    logic last;   // D + L, late in a strobe cycle
    logic late;   // above D + L
  } age_class_t;

  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_push;
  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_full;
  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_empty;
  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_pop;
  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_late;
  logic          [COLUMNS_PER_QUADRANT-1:0] fifo_mismatch;
  column_hit_t   [COLUMNS_PER_QUADRANT-1:0] fifo_head;

  logic          [COLUMNS_PER_QUADRANT-1:0] waiting;
  logic          [COLUMNS_PER_QUADRANT-1:0] ahead;
  logic          [COLUMNS_PER_QUADRANT-1:0] candidates;
  logic          [             LOCAL_W-1:0] grant_column;
  logic          [             LOCAL_W-1:0] merge_pointer_r;
  logic          [             LOCAL_W-1:0] merge_pointer_nxt;
  logic                                     merge_take;
  logic                                     merge_valid_r;
  logic                                     merge_valid_nxt;
  logic          [             LOCAL_W-1:0] merge_column_r;
  column_hit_t                              merge_hit_r;

  logic          [             STAMP_W-1:0] stamp_age;
  logic          [               TAG_W-1:0] extended_tag;
  logic                                     hit_valid_r;
  logic                                     hit_valid_nxt;
  hit_t                                     hit_r;

  logic          [               TAG_W-1:0] age_tag;
  logic          [               TAG_W-1:0] age_now;
  logic          [               TAG_W-1:0] age_bound;
  age_class_t                               age_class_nxt;
  age_class_t                               age_class_r;
  logic                                     age_mismatch;
  logic                                     write_ready;
  logic                                     write_late;
  logic                                     hold;
  logic                                     advance;
  logic                                     write_valid_r;
  logic                                     write_valid_nxt;
  logic          [          HIT_CODE_W-1:0] hit_code;
  hit_codeword_t                            write_codeword_r;
  logic                                     drop_valid_r;
  logic          [               TAG_W-1:0] drop_tag_r;
  logic                                     control_mismatch;

  logic                                     late_check;
  logic          [               TAG_W-1:0] late_tag;
  logic          [             STAMP_W-1:0] late_stamp;
  logic          [             STAMP_W-1:0] late_age;
  logic                                     own_late;
  logic                                     check_slot_r;
  logic                                     own_late_r;
  logic          [               TAG_W-1:0] late_tag_r;
  logic                                     check_late;

  logic                                     index_corrected;
  logic                                     index_uncorrectable;
  logic                                     index_mismatch;
  logic                                     mismatch_r;

  // OUT OF RESET
  logic                                     run;

  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  // COLUMN FIFOS
  // No column transfer is accepted while the collector is in reset.
  assign o_column_ready = ~fifo_full & {COLUMNS_PER_QUADRANT{run}};
  assign fifo_push      = i_column_valid & o_column_ready;

  for (genvar column = 0; column < COLUMNS_PER_QUADRANT; column++) begin : g_fifo
    fv_column_fifo #(
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rst_tmr_n (i_rst_tmr_n),
        .i_push      (fifo_push[column]),
        .i_push_hit  (i_column_hit[column]),
        .o_full      (fifo_full[column]),
        .o_empty     (fifo_empty[column]),
        .o_head      (fifo_head[column]),
        .i_pop       (fifo_pop[column]),
        .i_late_check(late_check),
        .i_late_stamp(late_stamp),
        .o_late_match(fifo_late[column]),
        .o_mismatch  (fifo_mismatch[column])
    );
  end

  // MERGE
  // Round robin from the column after the last one served, one hit per cycle.
  assign waiting = ~fifo_empty;

  always_comb begin
    for (int column = 0; column < COLUMNS_PER_QUADRANT; column++) begin
      ahead[column] = (LOCAL_W'(column) >= merge_pointer_r);
    end
    candidates = ((waiting & ahead) != '0) ? (waiting & ahead) : waiting;
  end

  assign merge_take = advance && (waiting != '0);
  assign merge_valid_nxt = advance ? (waiting != '0) : merge_valid_r;
  assign fifo_pop = merge_take ? (candidates & (~candidates + COLUMNS_PER_QUADRANT'(1))) : '0;

  always_comb begin
    grant_column = '0;
    for (int column = 0; column < COLUMNS_PER_QUADRANT; column++) begin
      if (fifo_pop[column]) begin
        grant_column = grant_column | LOCAL_W'(column);
      end
    end
  end

  assign merge_pointer_nxt = merge_take ? grant_column + LOCAL_W'(1) : merge_pointer_r;

  always_ff @(posedge i_clk) begin
    if (merge_take) begin
      merge_column_r <= grant_column;
      merge_hit_r    <= fifo_head[grant_column];
    end
  end

  // STAMP EXTENSION
  // The hit belongs to the latest crossing, up to now, whose low tag bits equal its stamp.
  assign stamp_age    = i_timebase.tag[STAMP_W-1:0] - merge_hit_r.stamp;
  assign extended_tag = i_timebase.tag - TAG_W'(stamp_age);

  assign hit_valid_nxt = advance ? merge_valid_r : hit_valid_r;

  always_ff @(posedge i_clk) begin
    if (merge_valid_r && advance) begin
      hit_r <= '{
          column: COLUMN_W'(FIRST_COLUMN) + COLUMN_W'(merge_column_r),
          row: merge_hit_r.row,
          toa: merge_hit_r.tdc[TDC_W-1-:TOA_W],
          tot: merge_hit_r.tdc[CAL_W+:TOT_W],
          cal: merge_hit_r.tdc[CAL_W-1:0],
          tag: extended_tag
      };
    end
  end

  // WRITE AGE
  // A hit is written only while its age is D to D + L crossings. The hit that the write register
  // holds next is classed against this cycle's tag, and the next cycle adds one crossing if it is
  // a strobe cycle. The next tag is not predicted, because a strobe error lengthens the crossing.
  assign age_tag = advance ? hit_r.tag : write_codeword_r.hit.tag;
  assign age_now = i_timebase.tag - age_tag;
  assign age_bound = TAG_W'(READOUT_DELAY) + TAG_W'(i_config.late_bound);

  // An empty write register is classed as zero, so that its copies hold nothing that reset did
  // not define.
  assign age_class_nxt = write_valid_nxt ?
      '{
          ready: age_now >= TAG_W'(READOUT_DELAY),
          due: age_now == TAG_W'(READOUT_DELAY - 1),
          last: age_now == age_bound,
          late: age_now > age_bound
      }
      : '0;

  // The class decides the write as much as the valid bits do, so it is triplicated like them.
  fv_tmr_reg #(
      .WIDTH($bits(age_class_t))
  ) u_age_class (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (age_class_nxt),
      .o_q       (age_class_r),
      .o_mismatch(age_mismatch)
  );

  assign write_ready     = age_class_r.ready || (age_class_r.due && i_timebase.phase0);
  assign write_late      = age_class_r.late || (age_class_r.last && i_timebase.phase0);

  // A hit younger than D crossings stays in the write register, and the merge and hit registers
  // wait behind it. With regular strobes every hit is old enough when it arrives.
  assign hold            = write_valid_r && !write_ready;
  assign advance         = !hold;

  assign write_valid_nxt = hit_valid_r || hold;

  // ENCODE AND WRITE
  fv_secded_enc #(
      .DATA_W(HIT_W)
  ) u_encode (
      .i_data(hit_r),
      .o_code(hit_code)
  );

  always_ff @(posedge i_clk) begin
    if (hit_valid_r && advance) begin
      write_codeword_r <= '{hit: hit_r, code: hit_code};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
    end else begin
      drop_valid_r <= write_valid_r && write_late;
    end
  end

  always_ff @(posedge i_clk) begin
    drop_tag_r <= write_codeword_r.hit.tag;
  end

  assign o_write_valid    = write_valid_r && write_ready && !write_late;
  assign o_write_codeword = write_codeword_r;

  // PIPELINE CONTROL
  fv_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       ({merge_pointer_nxt, merge_valid_nxt, hit_valid_nxt, write_valid_nxt}),
      .o_q       ({merge_pointer_r, merge_valid_r, hit_valid_r, write_valid_r}),
      .o_mismatch(control_mismatch)
  );

  // LATENESS CHECK
  // Every hit still waiting is compared in the strobe cycle, up to the write register, whose hit
  // is dropped in that cycle if it has just turned late.
  assign late_check = i_timebase.phase0 && run;
  assign late_tag   = i_timebase.tag - TAG_W'(READOUT_DELAY) - TAG_W'(i_config.late_bound) - TAG_W'(1);
  assign late_stamp = late_tag[STAMP_W-1:0];
  assign late_age = STAMP_W'(READOUT_DELAY) + STAMP_W'(i_config.late_bound) + STAMP_W'(1);

  assign own_late = late_check && ((fifo_late != '0)
      || (merge_valid_r && (merge_hit_r.stamp == late_stamp))
      || (hit_valid_r && (hit_r.tag[STAMP_W-1:0] == late_stamp))
      || (write_valid_r && (write_codeword_r.hit.tag[STAMP_W-1:0] == late_stamp)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_slot_r <= 1'b0;
      own_late_r   <= 1'b0;
    end else begin
      check_slot_r <= late_check;
      own_late_r   <= own_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_check) begin
      late_tag_r <= late_tag;
    end
  end

  // The column readout reports its discarded latches in the cycle after the check.
  assign check_late = check_slot_r && (own_late_r || (i_column_late != '0));

  fv_late_reporter u_late_reporter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timebase  (i_timebase),
      .i_check     (late_check),
      .i_late_age  (late_age),
      .i_check_slot(check_slot_r),
      .i_check_late(check_late),
      .i_check_tag (late_tag_r),
      .i_drop_valid(drop_valid_r),
      .i_drop_tag  (drop_tag_r),
      .o_late_valid(o_late_valid),
      .o_late_tag  (o_late_tag)
  );

  // INDEX
  fv_crossing_index u_index (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_tmr_n      (i_rst_tmr_n),
      .i_run            (run),
      .i_timebase       (i_timebase),
      .i_write_pointer  (i_write_pointer),
      .i_retire_request (i_retire_request),
      .i_retire_tag     (i_retire_tag),
      .o_retire_done    (o_retire_done),
      .o_retire_response(o_retire_response),
      .i_lookup_request (i_lookup_request),
      .i_lookup_tag     (i_lookup_tag),
      .o_lookup_done    (o_lookup_done),
      .o_lookup_response(o_lookup_response),
      .o_corrected      (index_corrected),
      .o_uncorrectable  (index_uncorrectable),
      .o_mismatch       (index_mismatch)
  );

  // COUNT STEPS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= 1'b0;
    end else begin
      mismatch_r <= (fifo_mismatch != '0) || control_mismatch || age_mismatch || index_mismatch;
    end
  end

  always_comb begin
    o_count_steps                            = '0;
    o_count_steps[COUNT_LATE_HITS]           = COUNT_STEP_W'(drop_valid_r);
    o_count_steps[COUNT_INDEX_CORRECTED]     = COUNT_STEP_W'(index_corrected);
    o_count_steps[COUNT_INDEX_UNCORRECTABLE] = COUNT_STEP_W'(index_uncorrectable);
    o_count_steps[COUNT_TMR_COLLECTOR]       = COUNT_STEP_W'(mismatch_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TAG_W-1:0] written_age;
  assign written_age = tag_age(i_timebase.tag, o_write_codeword.hit.tag);

  a_write_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write_valid |-> (written_age >= TAG_W'(READOUT_DELAY)));

  a_write_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_write_valid && $stable(
      i_config.late_bound
  )) |-> (written_age <= age_bound));

  a_stamp_extension_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_valid_r |-> (int'(stamp_age) < STAMP_AGE_LIMIT));

  a_merge_column_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fifo_pop));

  a_write_column_in_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write_valid |-> (o_write_codeword.hit.column[COLUMN_W-1:LOCAL_W] == QUADRANT_W'(QUADRANT)));

  for (genvar column = 0; column < COLUMNS_PER_QUADRANT; column++) begin : g_column_check
    a_column_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_column_valid[column] && !o_column_ready[column])
        |=> ((i_column_valid[column] && $stable(
        i_column_hit[column]
    )) || i_timebase.phase0));

    a_column_late_after_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_column_late[column] |-> check_slot_r);
  end

  initial begin
    if (QUADRANT < 0 || QUADRANT >= QUADRANTS)
      $error("fv_quadrant_collector: QUADRANT out of range");
  end
`endif

endmodule
