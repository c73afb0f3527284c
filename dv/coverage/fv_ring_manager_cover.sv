// Ring overflow under a hold and reads retried behind a write.
module fv_ring_manager_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_drop,
    input logic i_hold_valid,
    input logic i_read_valid,
    input logic i_read_ready
);

  drop_while_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop && i_hold_valid);
  // The ring also holds off reads while its run flag is low, which is no retry.
  read_retried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_read_valid && !i_read_ready);

endmodule
