// Chip-level cases that need the timing unit and the matcher together.
module fv_roc_top_cover
  import fv_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input count_steps_t i_steps_timing,
    input logic         i_head_valid
);

  off_orbit_bc0_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_steps_timing[COUNT_BC0_OFF_ORBIT] != '0) && i_head_valid);

endmodule
