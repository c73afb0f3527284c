// Sticky status bits as they are set.
module fv_status_counters_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_set_off_orbit,
    input logic i_set_strobe_error,
    input logic i_set_command_error,
    input logic i_set_uncorrectable,
    input logic i_set_mismatch
);

  sticky_off_orbit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_off_orbit);
  sticky_strobe_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_strobe_error);
  sticky_command_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_command_error);
  sticky_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_uncorrectable);
  sticky_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_mismatch);

endmodule
