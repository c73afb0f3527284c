// Trailer status bits, link rates and link resets at the framer.
module fv_framer_cover
  import fv_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_trailer_sent,   // trailer word 1 leaves in this slot
    input logic [LINK_W-1:0] i_status,
    input logic              i_frame_sent,
    input logic [RATE_W-1:0] i_rate,
    input logic              i_link_reset,
    input logic              i_in_frame,
    input logic              i_in_burst,
    input logic              i_between_frames
);

  // TRAILER STATUS
  status_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_OVERFLOW]);
  status_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_DROPPED]);
  status_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trailer_sent && i_status[STATUS_LATE]);
  status_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_EXPIRED]);
  status_index_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_INDEX_ERROR]);
  status_hit_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_HIT_ERROR]);
  status_link_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_LINK_RESET]);
  status_slot_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_SLOT_MISMATCH]);
  status_entry_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_ENTRY_ERROR]);
  status_ec0_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_EC0_OVERFLOW]);
  status_quadrant_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_QUADRANT_LSB]);
  status_quadrant_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_QUADRANT_LSB+1]);
  status_quadrant_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_QUADRANT_LSB+2]);
  status_quadrant_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && i_status[STATUS_QUADRANT_LSB+3]);

  // A flagged trailer is still covered by the CRC word that follows it.
  flagged_trailer_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trailer_sent && (i_status[STATUS_ENTRY_ERROR:STATUS_DROPPED] != '0));

  // RATES
  frame_at_320 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_sent && (i_rate == RATE_320));
  frame_at_640 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_sent && (i_rate == RATE_640));
  frame_at_1280 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_sent && (i_rate == RATE_1280));

  // LINK RESET
  link_reset_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset && i_in_frame);
  link_reset_between_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset && i_between_frames);
  link_reset_in_sync_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset && i_in_burst);

endmodule
