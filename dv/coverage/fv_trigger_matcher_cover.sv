// Search late bound held above a lowered late bound.
module fv_trigger_matcher_cover
  import fv_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input config_t i_config,
    input logic    i_trigger_valid
);

  search_bound_above_late_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_config.search_late_bound > i_config.late_bound));

endmodule
