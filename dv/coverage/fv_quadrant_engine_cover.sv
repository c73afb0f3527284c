// Search outcomes of one quadrant engine.
module fv_quadrant_engine_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_compare,
    input logic i_range_empty,
    input logic i_end_retired,
    input logic i_start_on_retire,
    input logic i_reading,
    input logic i_expired_now,
    input logic i_marker_write,
    input logic i_marker_late,
    input logic i_hit_uncorrectable
);

  end_retired_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_compare && !i_range_empty && i_end_retired);
  empty_range_on_retire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_compare && i_range_empty && i_start_on_retire);
  expiry_during_search :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reading && i_expired_now);
  marker_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_write && i_marker_late);
  stored_hit_double_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_uncorrectable);

endmodule
