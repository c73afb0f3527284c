// Overflow records that go on counting across an EC0.
module fv_overflow_record_cover
  import fv_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_place,
    input logic [TAG_W-1:0] i_count_after_ec0
);

  record_across_ec0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_place && (i_count_after_ec0 != '0));

endmodule
