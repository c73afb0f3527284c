// Saturating statistics counters and sticky status bits of the cluster engine.
module fv_cluster_counters
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic [CLUSTER_COUNTERS-1:0][COUNT_STEP_W-1:0] i_count_steps,
    input  logic                                          i_clear_counters,
    input  logic                                          i_clear_sticky,
    output logic [CLUSTER_COUNTERS-1:0][   COUNTER_W-1:0] o_counters,
    output logic [        STICKY_W-1:0]                   o_sticky
);

  localparam logic [COUNTER_W-1:0] COUNTER_FULL = '1;

  // COUNTERS
  logic [CLUSTER_COUNTERS-1:0][COUNTER_W-1:0] counter_r;

  for (genvar k = 0; k < CLUSTER_COUNTERS; k++) begin : g_counter
    logic [COUNTER_W:0] sum;

    assign sum = {1'b0, counter_r[k]} + (COUNTER_W + 1)'(i_count_steps[k]);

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
  logic [        STICKY_W-1:0] sticky_r;
  logic [        STICKY_W-1:0] sticky_set;
  // Frames in, frames out and calibration fallbacks are normal traffic and set no bit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CLUSTER_COUNTERS-1:0] stepped;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < CLUSTER_COUNTERS; k++) begin : g_stepped
    assign stepped[k] = i_count_steps[k] != '0;
  end

  assign sticky_set[STICKY_INPUT] = |{
          stepped[COUNT_INPUT_ERRORS], stepped[COUNT_WORD_ERRORS], stepped[COUNT_DISCARDED]
      };
  assign sticky_set[STICKY_LOSS] = |{
          stepped[COUNT_DROPPED], stepped[COUNT_TRUNCATED], stepped[COUNT_RUN_OVERFLOWS]
      };
  assign sticky_set[STICKY_OVERFULL] = stepped[COUNT_OVERFULL];
  assign sticky_set[STICKY_COEF] = stepped[COUNT_COEF_SINGLE] || stepped[COUNT_COEF_DOUBLE];
  assign sticky_set[STICKY_INTERNAL] = |{
          stepped[COUNT_STORE_ERRORS], stepped[COUNT_CAM_PARITY], stepped[COUNT_CLAIM_ERRORS]
      };
  assign sticky_set[STICKY_TMR] = stepped[COUNT_TMR_MISMATCH];

  // A cause in the cycle of a clear sets its bit again, so it is not lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else if (i_clear_sticky) begin
      sticky_r <= sticky_set;
    end else begin
      sticky_r <= sticky_r | sticky_set;
    end
  end

  assign o_sticky = sticky_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_counters |=> o_counters == '0);

  a_sticky_only_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear_sticky |=> (o_sticky & $past(
      o_sticky
  )) == $past(
      o_sticky
  ));
`endif

endmodule
