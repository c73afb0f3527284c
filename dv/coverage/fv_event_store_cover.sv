// Admission, truncation, rollback and dropped runs at the cluster engine's event store.
module fv_event_store_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,       // start item in the write stage
    input logic i_word_room,
    input logic i_list_room,
    input logic i_cut_hit,     // hit discarded for want of words
    input logic i_rollback,    // an admitted open event is cut
    input logic i_run_start,   // a dropped event opens a run
    input logic i_run_join,    // it joins the waiting run
    input logic i_run_second,  // it joins after the L1ID restarted
    input logic i_run_lost,    // it cannot join
    input logic i_run_placed   // the run goes to the event list
);

  // ADMISSION
  dropped_for_words :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_word_room);
  dropped_for_list :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_word_room && !i_list_room);
  hit_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_hit);
  cut_frame_rolled_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rollback);

  // DROPPED RUNS
  run_opened :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start);
  run_joined :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_join);
  run_joined_after_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_second);
  run_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_lost);
  run_placed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_placed);

endmodule
