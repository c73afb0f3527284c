// Proof wrapper for the token bus of one column.
module formal_column
  import fv_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_sample,
    input logic [STAMP_W-1:0] i_stamp,
    input logic               i_late_check,
    input logic [STAMP_W-1:0] i_late_age,
    input logic [   ROWS-1:0] i_mask,
    input logic [   ROWS-1:0] i_fe_hit,
    input logic               i_lost_clear,
    input logic               i_ready
);

  localparam int WAIT_W = ROW_W + 1;
  localparam int LATE_AGE_MIN = READOUT_DELAY + 1;
  localparam int LATE_AGE_MAX = READOUT_DELAY + (1 << LATE_BOUND_W);

  // The TDC data steer nothing in the arbiter, so they are tied off to keep the model small.
  logic                                                                             valid;
  column_hit_t                                                                      hit;
  logic                                                                             late;
  logic        [fv_column_pkg::COLUMN_COUNT_W-1:0]                                  flag_count;
  logic        [fv_column_pkg::COLUMN_COUNT_W-1:0]                                  late_count;
  logic        [fv_column_pkg::COLUMN_COUNT_W-1:0]                                  lost_count_step;
  logic        [                         ROWS-1:0][fv_column_pkg::LOST_COUNT_W-1:0] lost_count;
  logic                                                                             mismatch;

  fv_column u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_tmr_n      ({TMR_COPIES{i_rst_n}}),
      .i_sample         (i_sample),
      .i_stamp          (i_stamp),
      .i_late_check     (i_late_check),
      .i_late_age       (i_late_age),
      .i_mask           (i_mask),
      .i_fe_hit         (i_fe_hit),
      .i_fe_tdc         ('0),
      .i_lost_clear     (i_lost_clear),
      .o_valid          (valid),
      .o_hit            (hit),
      .i_ready          (i_ready),
      .o_late           (late),
      .o_flag_count     (flag_count),
      .o_late_count     (late_count),
      .o_lost_count_step(lost_count_step),
      .o_lost_count     (lost_count),
      .o_mismatch       (mismatch)
  );

  // ENVIRONMENT
  // Hits are sampled only in strobe cycles, which are the cycles of the lateness check.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_sample || i_late_check);
    assume (int'(i_late_age) >= LATE_AGE_MIN);
    assume (int'(i_late_age) <= LATE_AGE_MAX);
  end

  // READS WAITED PER ROW
  logic [ROWS-1:0][WAIT_W-1:0] reads_waited_r;

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (!i_rst_n || !u_dut.request[row] || u_dut.grant[row]) begin
        reads_waited_r[row] <= '0;
      end else if (u_dut.read) begin
        reads_waited_r[row] <= reads_waited_r[row] + WAIT_W'(1);
      end
    end
  end

  // PROGRESS BOUND
  // A waiting row is passed over by at most 15 reads, so the 16th read of the column takes it.
  // Every read that passes a row also moves the token at least one row closer to it, which is
  // the second check and makes the bound inductive.
  logic [ROWS-1:0][ROW_W-1:0] token_distance;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      token_distance[row] = ROW_W'(row) - u_dut.token_r;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int row = 0; row < ROWS; row++) begin
        assert (int'(reads_waited_r[row]) < ROWS);
        if (reads_waited_r[row] != '0) begin
          assert (int'(reads_waited_r[row]) + int'(token_distance[row]) < ROWS);
        end
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (int'(reads_waited_r[0]) == ROWS - 1);
    end
  end

endmodule
