// Frame kinds, claims and their errors at the clusterer's event reader.
module fv_cluster_reader_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_single,          // a hit word leaves as a single-hit record
    input logic i_overfull,        // of an event of more than 128 hits
    input logic i_single_dropped,  // an uncorrectable hit word gives no record
    input logic i_run_frame,       // header of a frame of a dropped run
    input logic i_run_second,      // in the run's part after the L1ID restart
    input logic i_lost_frame,      // header of the frame of a lost entry
    input logic i_claim_wait,      // the reader's event has no bank yet
    input logic i_claim_error,
    input logic i_parity_error     // a record with a hit that failed its parity check
);

  // FRAME KINDS
  single_hit_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_single && !i_overfull);
  overfull_as_singles :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_single && i_overfull);
  single_word_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_single_dropped);
  run_header_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_frame);
  run_after_l1id_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_frame && i_run_second);
  lost_entry_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lost_frame);

  // CLAIMS
  claim_waits_for_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_wait);
  claim_count_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_error);
  record_parity_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parity_error);

endmodule
