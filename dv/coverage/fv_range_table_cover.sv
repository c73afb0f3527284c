// Loss ranges clipped to the leaving limit, seen at the table output.
module fv_range_table_cover
  import fv_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input loss_range_t [LOSS_RANGES-1:0] i_ranges
);

  loss_range_t [LOSS_RANGES-1:0] previous_r;

  always_ff @(posedge i_clk) begin
    previous_r <= i_ranges;
  end

  // A clip moves the first tag up and keeps the last one. A new range in a freed entry cannot
  // look like this, because its last tag is never older than the limit the old range left by.
  logic clipped;

  always_comb begin
    clipped = 1'b0;
    for (int r = 0; r < LOSS_RANGES; r++) begin
      clipped |= previous_r[r].valid && i_ranges[r].valid
          && (i_ranges[r].last == previous_r[r].last)
          && (tag_age(i_ranges[r].last, i_ranges[r].first) <
          tag_age(previous_r[r].last, previous_r[r].first));
    end
  end

  range_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clipped);

endmodule
