// Drop ranges clipped to the leaving limit.
module fv_ring_drop_table_cover
  import fv_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input loss_range_t [LOSS_RANGES-1:0] i_ranges,
    input loss_range_t [LOSS_RANGES-1:0] i_kept
);

  logic clipped;

  always_comb begin
    clipped = 1'b0;
    for (int r = 0; r < LOSS_RANGES; r++) begin
      clipped |= i_kept[r].valid && (i_kept[r].first != i_ranges[r].first);
    end
  end

  range_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clipped);

endmodule
