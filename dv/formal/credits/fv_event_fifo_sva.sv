// Word order of the event FIFO against a reference queue, bound into every event FIFO.
module fv_event_fifo_sva
  import fv_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_write,
    input event_word_t i_wdata,
    input logic        i_pop,
    input event_word_t o_head,
    input logic        o_empty,
    input logic        full
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // REFERENCE QUEUE
  event_word_t queue      [$];
  event_word_t queue_head;
  int          queue_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue.delete();
    end else begin
      if (i_pop && (queue.size() != 0)) begin
        void'(queue.pop_front());
      end
      if (i_write && !full) begin
        queue.push_back(i_wdata);
      end
    end
  end

  always_comb begin
    queue_size = queue.size();
    queue_head = (queue_size != 0) ? queue[0] : '0;
  end

  // WORD PROPERTIES
  p_no_write_when_full :
  assert property (i_write |-> !full);

  p_no_pop_when_empty :
  assert property (i_pop |-> !o_empty);

  p_empty_matches :
  assert property (o_empty == (queue_size == 0));

  p_head_in_order :
  assert property (!o_empty |-> (o_head == queue_head));

endmodule

bind fv_event_fifo fv_event_fifo_sva u_event_fifo_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_write(i_write),
    .i_wdata(i_wdata),
    .i_pop  (i_pop),
    .o_head (o_head),
    .o_empty(o_empty),
    .full   (full)
);
