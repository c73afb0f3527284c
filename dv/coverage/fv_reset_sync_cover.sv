// One reset chain released apart from the other two.
module fv_reset_sync_cover
  import fv_pkg::*;
(
    input logic                  i_clk,
    input logic [TMR_COPIES-1:0] i_rst_tmr_n
);

  chains_disagree :
  cover property (@(posedge i_clk) (i_rst_tmr_n != '0) && (i_rst_tmr_n != '1));

endmodule
