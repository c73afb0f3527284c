// Column readout: pixel latches and token buses of all columns, hit count and loss tallies.
module fv_column_readout (
    input logic i_clk,
    input logic i_rst_n,
    input logic [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input logic [fv_pkg::TMR_COPIES-1:0] i_release_tmr_n,
    // The crossing count and most configuration fields belong to other units.
    // verilator lint_off UNUSEDSIGNAL
    input fv_pkg::timebase_t i_timebase,
    input fv_pkg::config_t i_config,
    // verilator lint_on UNUSEDSIGNAL
    input logic [fv_pkg::PIXELS-1:0] i_fe_hit,
    input logic [fv_pkg::PIXELS-1:0][fv_pkg::TOA_W-1:0] i_fe_toa,
    input logic [fv_pkg::PIXELS-1:0][fv_pkg::TOT_W-1:0] i_fe_tot,
    input logic [fv_pkg::PIXELS-1:0][fv_pkg::CAL_W-1:0] i_fe_cal,
    output logic [fv_pkg::COLUMNS-1:0] o_column_valid,
    output fv_pkg::column_hit_t [fv_pkg::COLUMNS-1:0] o_column_hit,
    input logic [fv_pkg::COLUMNS-1:0] i_column_ready,
    output logic [fv_pkg::COLUMNS-1:0] o_column_late,
    output logic o_hit_count_valid,
    output logic [fv_pkg::HIT_COUNT_W-1:0] o_hit_count,
    output logic [fv_pkg::TAG_W-1:0] o_hit_count_tag,
    input logic i_lost_clear,
    output logic [fv_pkg::PIXELS-1:0][fv_column_pkg::LOST_COUNT_W-1:0] o_lost_count,
    output fv_pkg::count_steps_t o_count_steps
);

  import fv_pkg::*;
  import fv_column_pkg::*;

  logic                                                      run;
  logic                                                      sample;
  logic                                                      late_check;
  logic [        STAMP_W-1:0]                                stamp;
  logic [        STAMP_W-1:0]                                late_age;

  logic [        COLUMNS-1:0][          ROWS-1:0][TDC_W-1:0] pixel_tdc;
  logic [        COLUMNS-1:0][COLUMN_COUNT_W-1:0]            flag_count;
  logic [        COLUMNS-1:0][COLUMN_COUNT_W-1:0]            late_count;
  logic [        COLUMNS-1:0][COLUMN_COUNT_W-1:0]            lost_count;
  logic [        COLUMNS-1:0]                                column_mismatch;

  logic                                                      flags_valid_r;
  logic [          TAG_W-1:0]                                flags_tag_r;
  logic                                                      hit_count_valid_r;
  logic [    HIT_COUNT_W-1:0]                                flag_sum;
  logic [    HIT_COUNT_W-1:0]                                hit_count_r;
  logic [          TAG_W-1:0]                                hit_count_tag_r;
  logic [READOUT_COUNT_W-1:0]                                late_sum;
  logic [READOUT_COUNT_W-1:0]                                lost_sum;
  logic [READOUT_COUNT_W-1:0]                                late_total_r;
  logic [READOUT_COUNT_W-1:0]                                lost_total_r;
  logic                                                      mismatch_r;
  logic [   COUNT_STEP_W-1:0]                                late_step;
  logic [   COUNT_STEP_W-1:0]                                lost_step;

  // OUT OF RESET
  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  // TIME BASE
  // Held hits are checked for lateness in the strobe cycle of every crossing. The check leaves out
  // the reset, which clears every latch at the end of the cycle anyway, to keep the reset tree off
  // the path from the check through the arbiters.
  assign sample     = i_timebase.phase0 && run;
  assign late_check = i_timebase.phase0;
  assign stamp      = i_timebase.tag[STAMP_W-1:0];
  assign late_age   = STAMP_W'(READOUT_DELAY) + STAMP_W'(i_config.late_bound) + STAMP_W'(1);

  // COLUMNS
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    for (genvar row = 0; row < ROWS; row++) begin : g_tdc
      assign pixel_tdc[column][row] = {
        i_fe_toa[column*ROWS+row], i_fe_tot[column*ROWS+row], i_fe_cal[column*ROWS+row]
      };
    end

    fv_column u_column (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_rst_tmr_n      (i_rst_tmr_n),
        .i_sample         (sample),
        .i_stamp          (stamp),
        .i_late_check     (late_check),
        .i_late_age       (late_age),
        .i_mask           (i_config.pixel_mask[column*ROWS+:ROWS]),
        .i_fe_hit         (i_fe_hit[column*ROWS+:ROWS]),
        .i_fe_tdc         (pixel_tdc[column]),
        .i_lost_clear     (i_lost_clear),
        .o_valid          (o_column_valid[column]),
        .o_hit            (o_column_hit[column]),
        .i_ready          (i_column_ready[column]),
        .o_late           (o_column_late[column]),
        .o_flag_count     (flag_count[column]),
        .o_late_count     (late_count[column]),
        .o_lost_count_step(lost_count[column]),
        .o_lost_count     (o_lost_count[column*ROWS+:ROWS]),
        .o_mismatch       (column_mismatch[column])
    );
  end

  // HIT COUNT
  // The column tallies are the first adder stage, this sum the second.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_valid_r     <= 1'b0;
      hit_count_valid_r <= 1'b0;
    end else begin
      flags_valid_r     <= sample;
      hit_count_valid_r <= flags_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample) begin
      flags_tag_r <= i_timebase.tag;
    end
  end

  always_comb begin
    flag_sum = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      flag_sum = flag_sum + HIT_COUNT_W'(flag_count[column]);
    end
  end

  always_ff @(posedge i_clk) begin
    hit_count_r     <= flag_sum;
    hit_count_tag_r <= flags_tag_r;
  end

  assign o_hit_count_valid = hit_count_valid_r;
  assign o_hit_count       = hit_count_r;
  assign o_hit_count_tag   = hit_count_tag_r;

  // LOSS TALLIES
  always_comb begin
    late_sum = '0;
    lost_sum = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      late_sum = late_sum + READOUT_COUNT_W'(late_count[column]);
      lost_sum = lost_sum + READOUT_COUNT_W'(lost_count[column]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_total_r <= '0;
      lost_total_r <= '0;
      mismatch_r   <= 1'b0;
    end else begin
      late_total_r <= late_sum;
      lost_total_r <= lost_sum;
      mismatch_r   <= (column_mismatch != '0);
    end
  end

  // A strobe cycle can discard or lose a hit in every pixel, far more than one count step holds.
  fv_count_spreader #(
      .IN_W(READOUT_COUNT_W)
  ) u_late_steps (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_events(late_total_r),
      .o_step  (late_step)
  );

  fv_count_spreader #(
      .IN_W(READOUT_COUNT_W)
  ) u_lost_steps (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_events(lost_total_r),
      .o_step  (lost_step)
  );

  // COUNT STEPS
  always_comb begin
    o_count_steps                      = '0;
    o_count_steps[COUNT_LATE_HITS]     = late_step;
    o_count_steps[COUNT_LOST_HITS]     = lost_step;
    o_count_steps[COUNT_TMR_COLLECTOR] = COUNT_STEP_W'(mismatch_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hit_count_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_count_valid |=> !o_hit_count_valid);

  a_hit_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit_count_valid |-> (o_hit_count <= HIT_COUNT_W'(PIXELS)));

  a_column_late_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_column_late != '0) |-> $past(
      late_check
  ));
`endif

endmodule
