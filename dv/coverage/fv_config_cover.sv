// Triplication mismatch in the configuration unit, which steps its own counter.
module fv_config_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mismatch
);

  mismatch_config :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mismatch);

endmodule
