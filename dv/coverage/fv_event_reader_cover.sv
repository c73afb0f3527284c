// Event FIFO word repair and slot realignment in the builder.
module fv_event_reader_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_corrected,
    input logic i_slot_mismatch
);

  event_word_repaired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_corrected);
  slot_realigned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_mismatch);

endmodule
