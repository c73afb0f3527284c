// Late bound settings, lateness and the index write of a phase-0 store.
module fv_quadrant_collector_cover
  import fv_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input config_t i_config,
    input logic    i_phase0,
    input logic    i_write_valid,
    input logic    i_column_late,
    input logic    i_late_drop
);

  late_bound_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && (i_config.late_bound == 0));
  late_bound_15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid && (i_config.late_bound == LATE_BOUND_W'(15)));
  waiting_hit_late_at_bound_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_column_late && (i_config.late_bound == 0));
  calibration_late_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_late_drop && (i_config.source == SOURCE_CALIBRATION));
  phase0_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase0 && i_write_valid);

endmodule
