// Credit balance of the quadrant engine against the words it has sent, bound into every engine.
module fv_quadrant_engine_sva
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input engine_state_e                      state,
    input logic          [EVENT_CREDIT_W-1:0] credits_r,
    input logic                               read_valid,
    input logic          [   IN_FLIGHT_W-1:0] in_flight,
    input logic                               resolved,
    input logic                               marker_write,
    input logic                               o_event_valid,
    input logic                               i_event_pop
);

  localparam int SUM_W = EVENT_CREDIT_W + 2;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // WORDS SENT AND NOT YET POPPED
  logic [SUM_W-1:0] words_out_r;
  logic [SUM_W-1:0] credits_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_out_r <= '0;
    end else begin
      words_out_r <= words_out_r + SUM_W'(o_event_valid) - SUM_W'(i_event_pop);
    end
  end

  assign credits_out = SUM_W'(read_valid) + SUM_W'(in_flight) + SUM_W'(o_event_valid) + words_out_r;

  // CREDIT PROPERTIES
  p_credits_within_depth :
  assert property (credits_r <= EVENT_CREDIT_W'(EVENT_DEPTH));

  p_credits_balance :
  assert property ((SUM_W'(credits_r) + credits_out) == SUM_W'(EVENT_DEPTH));

  p_reads_only_while_reading :
  assert property ((read_valid || (in_flight != '0)) |-> (state == ENGINE_READ));

  p_marker_not_with_hit :
  assert property (marker_write |-> !resolved);

endmodule

bind fv_quadrant_engine fv_quadrant_engine_sva u_quadrant_engine_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .state        (control_r.state),
    .credits_r    (credits_r),
    .read_valid   (search_r.read_valid),
    .in_flight    (search_r.in_flight),
    .resolved     (resolved),
    .marker_write (marker_write),
    .o_event_valid(o_event_valid),
    .i_event_pop  (i_event_pop)
);
