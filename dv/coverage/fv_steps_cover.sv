// Counter steps of one unit, one cover point per statistics counter.
module fv_steps_cover
  import fv_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input count_steps_t i_steps
);

  // ERRORS
  hit_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_HIT_CORRECTED] != '0);
  hit_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_HIT_UNCORRECTABLE] != '0);
  index_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_INDEX_CORRECTED] != '0);
  index_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_INDEX_UNCORRECTABLE] != '0);
  event_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_EVENT_CORRECTED] != '0);
  event_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_EVENT_UNCORRECTABLE] != '0);
  entry_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_ENTRY_CORRECTED] != '0);
  entry_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_ENTRY_UNCORRECTABLE] != '0);

  // COMMANDS AND TIME BASE
  command_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_COMMAND_CORRECTED] != '0);
  command_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_COMMAND_ERROR] != '0);
  command_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_COMMAND_RESERVED] != '0);
  bc0_off_orbit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_BC0_OFF_ORBIT] != '0);
  strobe_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_STROBE_ERROR] != '0);

  // TRIPLICATION MISMATCHES
  mismatch_timing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TMR_TIMING] != '0);
  mismatch_collector :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TMR_COLLECTOR] != '0);
  mismatch_ring :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TMR_RING] != '0);
  mismatch_matcher :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TMR_MATCHER] != '0);
  mismatch_builder :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TMR_BUILDER] != '0);

  // LOSSES AND TRIGGERS
  dropped_hits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_DROPPED_HITS] != '0);
  late_hits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_LATE_HITS] != '0);
  lost_hits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_LOST_HITS] != '0);
  ignored_l1a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_IGNORED_L1A] != '0);
  overflow_triggers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_OVERFLOW_TRIGGERS] != '0);
  expired_triggers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_EXPIRED_TRIGGERS] != '0);
  slot_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_SLOT_MISMATCH] != '0);
  triggers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_TRIGGERS] != '0);
  frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_FRAMES] != '0);
  ec0_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_EC0_OVERFLOW] != '0);
  link_resets :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_steps[COUNT_LINK_RESETS] != '0);

endmodule
