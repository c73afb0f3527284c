// Window settings, trigger spacing, expiry and entry repair at the trigger FIFO.
module fv_trigger_fifo_cover
  import fv_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_trigger_valid,
    input trigger_t                                        i_trigger,
    input logic     [      WINDOW_W-1:0]                   i_window_before,
    input logic     [      WINDOW_W-1:0]                   i_window_after,
    input logic     [  LATE_BOUND_W-1:0]                   i_search_late_bound,
    input logic     [  TRIGGER_SLOT_W:0]                   i_occupancy,
    input logic                                            i_busy,
    input logic     [     QUADRANTS-1:0]                   i_ring_low,
    input logic                                            i_sweep_expire,
    input logic                                            i_entry_corrected,
    input logic                                            i_head_pop,
    input logic                                            i_head_record,
    input logic     [TRIGGER_SLOT_W-1:0]                   i_head_slot,
    input logic     [     QUADRANTS-1:0][TRIGGER_SLOT_W:0] i_engine_pointer
);

  localparam int WINDOW_MAX = (1 << WINDOW_W) - 1;
  localparam int BUSY_PENDING = 24;

  // PREVIOUS TRIGGER
  logic             previous_valid_r;
  logic [TAG_W-1:0] previous_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_valid_r <= 1'b0;
      previous_tag_r   <= '0;
    end else if (i_trigger_valid) begin
      previous_valid_r <= 1'b1;
      previous_tag_r   <= i_trigger.tag;
    end
  end

  logic [TAG_W-1:0] window_low;
  logic [TAG_W-1:0] window_high;
  logic             back_to_back;
  logic             engine_past_head;

  assign window_low   = i_trigger.tag - TAG_W'(i_window_before);
  assign window_high  = i_trigger.tag + TAG_W'(i_window_after);
  assign back_to_back = previous_valid_r && (tag_age(i_trigger.tag, previous_tag_r) == TAG_W'(1));

  // An engine that has just skipped the record sits one slot past it.
  always_comb begin
    engine_past_head = 1'b0;
    for (int q = 0; q < QUADRANTS; q++) begin
      engine_past_head |= i_engine_pointer[q][TRIGGER_SLOT_W-1:0] == i_head_slot + 1'b1;
    end
  end

  // WINDOW SETTINGS
  window_before_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_window_before == 0));
  window_before_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_window_before == WINDOW_W'(WINDOW_MAX)));
  window_after_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger_valid && (i_window_after == 0));
  window_after_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_window_after == WINDOW_W'(WINDOW_MAX)));
  search_late_bound_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_search_late_bound == 0));
  search_late_bound_15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && (i_search_late_bound == LATE_BOUND_W'(15)));

  // CORNERS
  window_across_tag_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && ((window_low > i_trigger.tag) || (window_high < i_trigger.tag)));
  back_to_back_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_valid && back_to_back && ((i_window_before != 0) || (i_window_after != 0)));

  // REVIEW CASES
  sweep_expires_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_expire);
  entry_corrected_by_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_corrected);
  busy_on_ring_space :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy && (i_ring_low != '0) && (i_occupancy < (TRIGGER_SLOT_W + 1)'(BUSY_PENDING)));
  record_framed_engine_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_pop && i_head_record && engine_past_head);

endmodule
