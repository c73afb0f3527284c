// Spreads a bursty event count over cycles in steps a statistics counter can take.
module fv_count_spreader #(
    parameter int IN_W = 9
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [                IN_W-1:0] i_events,
    output logic [fv_pkg::COUNT_STEP_W-1:0] o_step
);

  import fv_pkg::*;
  import fv_column_pkg::*;

  localparam logic [BACKLOG_W-1:0] STEP_MAX = BACKLOG_W'((1 << COUNT_STEP_W) - 1);

  logic [BACKLOG_W-1:0] backlog_r;
  logic [  BACKLOG_W:0] backlog_sum;
  logic [BACKLOG_W-1:0] step;

  // STEP
  assign step = (backlog_r > STEP_MAX) ? STEP_MAX : backlog_r;
  assign o_step = COUNT_STEP_W'(step);

  // BACKLOG
  // The backlog saturates because the counters it feeds saturate at the same width.
  assign backlog_sum = {1'b0, backlog_r - step} + (BACKLOG_W + 1)'(i_events);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else if (backlog_sum[BACKLOG_W]) begin
      backlog_r <= '1;
    end else begin
      backlog_r <= backlog_sum[BACKLOG_W-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (IN_W >= BACKLOG_W) $error("fv_count_spreader: IN_W must be below BACKLOG_W");
  end
`endif

endmodule
