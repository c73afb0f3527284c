// Dropped-run record of the event store, gathering events dropped whole by their L1IDs.
module fv_dropped_run
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                             i_clk,
    // The voted reset only qualifies the assertions, so synthesis leaves it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                             i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [  TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                             i_drop,           // end of a dropped event
    input  logic          [      L1ID_W-1:0] i_l1id,
    input  logic          [ROC_STATUS_W-1:0] i_roc_status,
    input  logic                             i_place,          // waiting run goes to the list
    input  logic                             i_flag_taken,     // an event entry took the flag
    output logic                             o_waiting,
    output run_boundary_t                    o_entry,
    output logic                             o_overflow_flag,
    output logic                             o_lost,           // pulse
    output logic                             o_mismatch
);

  localparam logic [RUN_COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic                    waiting;
    logic [L1ID_W-1:0]       first_l1id;
    logic [RUN_COUNT_W-1:0]  count;
    logic [RUN_COUNT_W-1:0]  second_count;
    logic [ROC_STATUS_W-1:0] roc_status;
    logic                    overflow_flag;  // for the next committed event
  } run_t;

  run_t              run_r;
  run_t              run_nxt;
  logic [L1ID_W-1:0] next_l1id;
  logic              join_first;
  logic              join_second;

  fv_tmr_reg #(
      .WIDTH($bits(run_t))
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (run_nxt),
      .o_q       (run_r),
      .o_mismatch(o_mismatch)
  );

  // JOIN RULES
  assign next_l1id = run_r.first_l1id + L1ID_W'(run_r.count);

  assign join_first = run_r.waiting && (run_r.second_count == '0) && (i_l1id == next_l1id)
      && (run_r.count != COUNT_MAX);

  assign join_second = run_r.waiting && !join_first && (i_l1id == L1ID_W'(run_r.second_count))
      && (run_r.second_count != COUNT_MAX);

  assign o_lost = i_drop && run_r.waiting && !join_first && !join_second;

  // NEXT RECORD
  // A drop never meets a placement, because the run is placed only outside END cycles.
  always_comb begin
    run_nxt = run_r;

    if (i_place) begin
      run_nxt.waiting      = 1'b0;
      run_nxt.first_l1id   = '0;
      run_nxt.count        = '0;
      run_nxt.second_count = '0;
      run_nxt.roc_status   = '0;
    end

    if (i_drop && !run_r.waiting) begin
      run_nxt.waiting      = 1'b1;
      run_nxt.first_l1id   = i_l1id;
      run_nxt.count        = RUN_COUNT_W'(1);
      run_nxt.second_count = '0;
      run_nxt.roc_status   = i_roc_status;
    end else if (i_drop && join_first) begin
      run_nxt.count      = run_r.count + RUN_COUNT_W'(1);
      run_nxt.roc_status = run_r.roc_status | i_roc_status;
    end else if (i_drop && join_second) begin
      run_nxt.second_count = run_r.second_count + RUN_COUNT_W'(1);
      run_nxt.roc_status   = run_r.roc_status | i_roc_status;
    end

    if (i_flag_taken) begin
      run_nxt.overflow_flag = 1'b0;
    end
    if (o_lost) begin
      run_nxt.overflow_flag = 1'b1;
    end
  end

  // ENTRY
  always_comb begin
    o_entry              = '0;
    o_entry.first_l1id   = run_r.first_l1id;
    o_entry.count        = run_r.count;
    o_entry.second_count = run_r.second_count;
    o_entry.roc_status   = run_r.roc_status;
  end

  assign o_waiting = run_r.waiting;
  assign o_overflow_flag = run_r.overflow_flag;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_place_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place |-> run_r.waiting);

  a_drop_not_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_place && i_drop));

  a_flag_not_with_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flag_taken && i_drop));

  a_waiting_run_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r.waiting |-> (run_r.count != '0));

  a_idle_run_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !run_r.waiting |-> ((run_r.count == '0) && (run_r.second_count == '0)));
`endif

endmodule
