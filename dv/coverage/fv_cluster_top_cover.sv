// Output backpressure of the cluster engine.
module fv_cluster_top_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stalled,   // o_valid high, i_ready low
    input logic i_fifo_full  // the clusterer's output item FIFO
);

  stall_with_full_fifo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stalled && i_fifo_full);

endmodule
