// Trigger sources and latency settings at the fast-command unit.
module fv_timing_cover
  import fv_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input config_t  i_config,
    input logic     i_trigger_valid,
    input trigger_t i_trigger
);

  logic external;
  assign external = i_trigger_valid && (i_trigger.trigger_type == TRIGGER_EXTERNAL);

  // SOURCES
  source_external :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) external);
  source_self :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_trigger.trigger_type == TRIGGER_SELF));
  source_calibration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_trigger.trigger_type == TRIGGER_CALIBRATION));

  // LATENCY RANGE ENDS
  latency_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) external && (i_config.latency == 16));
  latency_480 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) external && (i_config.latency == 480));

  // Self and calibration triggers at the largest latency, where a BCID taken as the current
  // one less the latency would be 480 crossings off.
  internal_trigger_latency_480 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_trigger.trigger_type != TRIGGER_EXTERNAL)
      && (i_config.latency == 480));

endmodule
