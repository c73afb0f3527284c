// Saturating statistics counters and sticky status bits.
module fv_status_counters
  import fv_pkg::*;
  import fv_config_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  count_sums_t                               i_count_steps,
    input  logic                                      i_clear_counters,
    input  logic                                      i_clear_sticky,
    output logic        [COUNTERS-1:0][COUNTER_W-1:0] o_counters,
    output logic        [STICKY_W-1:0]                o_sticky
);

  localparam logic [COUNTER_W-1:0] COUNTER_FULL = '1;

  // STEPS
  // The steps are registered on entry, because they arrive as a sum over every unit.
  count_sums_t steps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else begin
      steps_r <= i_count_steps;
    end
  end

  // COUNTERS
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_r;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    logic [COUNTER_W:0] sum;

    assign sum = {1'b0, counter_r[k]} + (COUNTER_W + 1)'(steps_r[k]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear_counters) begin
        counter_r[k] <= '0;
      end else begin
        counter_r[k] <= sum[COUNTER_W] ? COUNTER_FULL : sum[COUNTER_W-1:0];
      end
    end
  end

  assign o_counters = counter_r;

  // STICKY BITS
  logic [STICKY_W-1:0] sticky_r;
  logic [STICKY_W-1:0] sticky_set;

  assign sticky_set[STICKY_OFF_ORBIT] = steps_r[COUNT_BC0_OFF_ORBIT] != '0;
  assign sticky_set[STICKY_STROBE_ERROR] = steps_r[COUNT_STROBE_ERROR] != '0;
  assign sticky_set[STICKY_COMMAND_ERROR] = steps_r[COUNT_COMMAND_ERROR] != '0;
  assign sticky_set[STICKY_UNCORRECTABLE] = |{
          steps_r[COUNT_HIT_UNCORRECTABLE],
          steps_r[COUNT_INDEX_UNCORRECTABLE],
          steps_r[COUNT_EVENT_UNCORRECTABLE],
          steps_r[COUNT_ENTRY_UNCORRECTABLE]
      };
  assign sticky_set[STICKY_TMR_MISMATCH] = |{
          steps_r[COUNT_TMR_TIMING],
          steps_r[COUNT_TMR_COLLECTOR],
          steps_r[COUNT_TMR_RING],
          steps_r[COUNT_TMR_MATCHER],
          steps_r[COUNT_TMR_BUILDER],
          steps_r[COUNT_TMR_CONFIG]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_sticky) begin
      sticky_r <= '0;
    end else begin
      sticky_r <= sticky_r | sticky_set;
    end
  end

  assign o_sticky = sticky_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_counters |=> o_counters == '0);
`endif

endmodule
