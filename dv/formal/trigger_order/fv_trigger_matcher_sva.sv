// Frame order of the trigger FIFO head against the accepted triggers, bound into the matcher.
module fv_trigger_matcher_sva
  import fv_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_trigger_valid,
    input trigger_t      i_trigger,
    input trigger_head_t o_head,
    input logic          head_pop,
    input logic          fifo_empty,
    input logic          record_waiting
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ACCEPTED L1IDS
  // An uncorrectable entry leaves as one flagged frame whatever it held, so the check stops there
  // and starts again from the next empty FIFO. The FIFO counts as empty from its pointers, because
  // the head valid shows a new entry only a cycle after its write.
  logic [L1ID_W-1:0] accepted   [$];
  logic              tracking_r;
  logic              drained;

  assign drained = fifo_empty && !head_pop && !record_waiting;

  // FRAMES OF THE POPPED HEAD
  int   head_frames;
  logic frames_match;

  always_comb begin
    head_frames  = o_head.overflow ? int'(o_head.count) + int'(o_head.count_ec0) : 1;
    frames_match = head_frames <= accepted.size();
    for (int frame = 0; frame < head_frames && frame < accepted.size(); frame++) begin
      if (!o_head.overflow) begin
        frames_match &= (accepted[frame] == o_head.l1id);
      end else if (frame < int'(o_head.count)) begin
        frames_match &= (accepted[frame] == o_head.l1id + L1ID_W'(frame));
      end else if (!o_head.ec0_overflow) begin
        frames_match &= (accepted[frame] == L1ID_W'(frame - int'(o_head.count)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted.delete();
      tracking_r <= 1'b1;
    end else begin
      if (head_pop && tracking_r) begin
        if (o_head.entry_error) begin
          tracking_r <= 1'b0;
        end
        for (int frame = 0; frame < head_frames && accepted.size() != 0; frame++) begin
          void'(accepted.pop_front());
        end
      end
      if (drained && !tracking_r) begin
        accepted.delete();
        tracking_r <= 1'b1;
      end
      if (i_trigger_valid) begin
        accepted.push_back(i_trigger.l1id);
      end
    end
  end

  // ORDER PROPERTIES
  p_frames_in_order :
  assert property ((head_pop && tracking_r && !o_head.entry_error) |-> frames_match);

  p_frame_per_trigger :
  assert property ((drained && tracking_r) |-> (accepted.size() == 0));

endmodule

bind fv_trigger_matcher fv_trigger_matcher_sva u_trigger_matcher_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_trigger_valid(i_trigger_valid),
    .i_trigger      (i_trigger),
    .o_head         (o_head),
    .head_pop       (head_pop),
    .fifo_empty     (u_fifo.unpopped == '0),
    .record_waiting (u_fifo.record_waiting)
);
