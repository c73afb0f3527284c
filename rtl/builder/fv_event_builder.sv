// Event builder: quadrant event FIFOs, event reader and link framer.
module fv_event_builder (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                  [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                  [fv_pkg::TMR_COPIES-1:0] i_release_tmr_n,
    // Only the rate field is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fv_pkg::config_t                                i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [ fv_pkg::QUADRANTS-1:0] i_event_valid,
    input  fv_pkg::event_word_t   [ fv_pkg::QUADRANTS-1:0] i_event_word,
    output logic                  [ fv_pkg::QUADRANTS-1:0] o_event_pop,
    input  fv_pkg::trigger_head_t                          i_head,
    output logic                                           o_head_pop,
    input  logic                                           i_link_reset,
    output logic                  [    fv_pkg::LINK_W-1:0] o_link_word,
    output logic                                           o_link_valid,
    output fv_pkg::count_steps_t                           o_count_steps
);

  import fv_pkg::*;

  logic         [     QUADRANTS-1:0] fifo_empty;
  event_word_t  [     QUADRANTS-1:0] fifo_head;
  logic         [     QUADRANTS-1:0] fifo_pop;
  logic         [     QUADRANTS-1:0] fifo_mismatch;
  logic         [     QUADRANTS-1:0] event_pop_r;
  logic                              event_pop_mismatch;

  logic                              reader_start;
  logic         [TRIGGER_SLOT_W-1:0] reader_slot;
  logic                              reader_drain;
  logic                              reader_release;
  logic                              reader_done;
  logic         [        LINK_W-1:0] reader_status;
  logic                              hit_valid;
  event_word_t                       hit;
  logic                              hit_take;
  logic                              hit_corrected;
  logic                              hit_uncorrectable;
  logic                              event_corrected;
  logic                              event_uncorrectable;
  logic                              slot_mismatch;
  logic                              reader_mismatch;
  logic                              frame_sent;
  logic                              framer_mismatch;
  logic                              link_reset;
  logic                              run;

  count_steps_t                      count_steps_r;
  count_steps_t                      count_steps_nxt;

  // EVENT FIFOS
  for (genvar q = 0; q < QUADRANTS; q++) begin : g_fifo
    fv_event_fifo u_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_rst_tmr_n(i_rst_tmr_n),
        .i_write    (i_event_valid[q]),
        .i_wdata    (i_event_word[q]),
        .i_pop      (fifo_pop[q]),
        .o_head     (fifo_head[q]),
        .o_empty    (fifo_empty[q]),
        .o_mismatch (fifo_mismatch[q])
    );
  end

  // Credits go back to the matcher a cycle after the entry leaves.
  fv_tmr_reg #(
      .WIDTH(QUADRANTS)
  ) u_event_pop (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (fifo_pop),
      .o_q       (event_pop_r),
      .o_mismatch(event_pop_mismatch)
  );

  assign o_event_pop = event_pop_r;

  // EVENT READER
  fv_event_reader u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rst_tmr_n    (i_rst_tmr_n),
      .i_start        (reader_start),
      .i_slot         (reader_slot),
      .i_drain        (reader_drain),
      .i_release      (reader_release),
      .i_empty        (fifo_empty),
      .i_head         (fifo_head),
      .o_pop          (fifo_pop),
      .o_hit_valid    (hit_valid),
      .o_hit          (hit),
      .i_hit_take     (hit_take),
      .o_done         (reader_done),
      .o_status       (reader_status),
      .o_corrected    (event_corrected),
      .o_uncorrectable(event_uncorrectable),
      .o_slot_mismatch(slot_mismatch),
      .o_mismatch     (reader_mismatch)
  );

  // FRAMER
  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  assign link_reset = i_link_reset && run;

  fv_framer u_framer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rst_tmr_n        (i_rst_tmr_n),
      .i_rate             (i_config.rate),
      .i_head             (i_head),
      .o_head_pop         (o_head_pop),
      .i_link_reset       (link_reset),
      .o_reader_start     (reader_start),
      .o_reader_slot      (reader_slot),
      .o_reader_drain     (reader_drain),
      .o_reader_release   (reader_release),
      .i_hit_valid        (hit_valid),
      .i_hit              (hit),
      .o_hit_take         (hit_take),
      .o_hit_corrected    (hit_corrected),
      .o_hit_uncorrectable(hit_uncorrectable),
      .i_reader_done      (reader_done),
      .i_reader_status    (reader_status),
      .o_link_word        (o_link_word),
      .o_link_valid       (o_link_valid),
      .o_frame_sent       (frame_sent),
      .o_mismatch         (framer_mismatch)
  );

  // COUNTER STEPS
  always_comb begin
    count_steps_nxt = '0;
    count_steps_nxt[COUNT_EVENT_CORRECTED] =
        COUNT_STEP_W'(event_corrected) + COUNT_STEP_W'(hit_corrected);
    count_steps_nxt[COUNT_EVENT_UNCORRECTABLE] =
        COUNT_STEP_W'(event_uncorrectable) + COUNT_STEP_W'(hit_uncorrectable);
    count_steps_nxt[COUNT_SLOT_MISMATCH] = COUNT_STEP_W'(slot_mismatch);
    count_steps_nxt[COUNT_FRAMES] = COUNT_STEP_W'(frame_sent);
    count_steps_nxt[COUNT_LINK_RESETS] = COUNT_STEP_W'(link_reset);
    count_steps_nxt[COUNT_TMR_BUILDER] = COUNT_STEP_W'(
        (|fifo_mismatch) || event_pop_mismatch || reader_mismatch || framer_mismatch);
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
  a_pop_one_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_event_pop));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_event_valid, i_head.valid, i_link_reset}
  ));

  a_head_fields_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head.valid |-> !$isunknown(i_head));

  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_link_valid, o_link_word, o_head_pop, o_event_pop}
  ));
`endif

endmodule
