// Word errors, input errors and cut frames at the cluster engine's receiver.
module fv_cluster_receiver_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_outside,       // valid word outside a frame
    input logic i_item_start,    // valid word at an item start inside a frame
    input logic i_deciding,      // valid word after trailer word 2
    input logic i_armed,
    input logic i_idle,          // class of the word
    input logic i_sync,
    input logic i_fill,
    input logic i_header,
    input logic i_hit,
    input logic i_trailer,
    input logic i_unknown,
    input logic i_l1id_follows,
    input logic i_cut,           // the deciding word cuts the frame
    input logic i_crc_match,
    input logic i_count_match,   // trailer hit count equals the hits received
    input logic i_status_sync    // trailer word 1 is a sync word
);

  logic word_error_outside;

  assign word_error_outside = i_outside && i_armed;

  // WORD ERRORS OUTSIDE A FRAME
  outside_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) word_error_outside && i_hit);
  outside_trailer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) word_error_outside && i_trailer);
  outside_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) word_error_outside && i_fill);
  outside_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) word_error_outside && i_unknown);

  // SKIPPED WORDS IN A FRAME
  skipped_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_item_start && i_idle);
  skipped_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_item_start && i_unknown);
  skipped_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_start && i_header && !i_l1id_follows);

  // FRAME ENDS
  closed_by_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_start && i_header && i_l1id_follows);
  crc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_deciding && !i_cut && !i_crc_match);
  hit_count_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deciding && !i_cut && i_crc_match && !i_count_match);
  cut_at_item_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_item_start && i_sync);
  cut_after_trailer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_deciding && i_cut && !i_crc_match);
  cut_on_status_sync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deciding && i_cut && i_crc_match && i_status_sync);

endmodule
