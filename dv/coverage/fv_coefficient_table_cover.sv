// Scrubber repairs and the requests that meet them at the coefficient table.
module fv_coefficient_table_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_repair,           // a scrub write-back takes the port
    input logic i_repair_rewind,    // a second single error while the write-back waits
    input logic i_cancel_reading,   // commit to the word while its scrub read is on its way
    input logic i_cancel_waiting,   // commit to the word while its write-back waits
    input logic i_request_clearing  // load or commit during the clear after reset
);

  scrub_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_repair);
  scrub_rewind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_repair_rewind);
  write_back_cancelled_in_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel_reading);
  write_back_cancelled_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel_waiting);
  request_during_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_request_clearing);

endmodule
