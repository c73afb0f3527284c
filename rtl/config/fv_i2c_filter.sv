// Glitch filter of one synchronized I2C line.
module fv_i2c_filter
  import fv_pkg::*;
#(
    parameter int STABLE_CYCLES = 5
) (
    input  logic                  i_clk,
    input  logic [TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                  i_line,
    output logic                  o_level,
    output logic                  o_rise,       // o_level rises after this cycle
    output logic                  o_fall,       // o_level falls after this cycle
    output logic                  o_mismatch
);

  localparam int COUNT_W = $clog2(STABLE_CYCLES);

  typedef struct packed {
    logic               sampled;  // level holds a sample of the line
    logic               level;
    logic [COUNT_W-1:0] count;    // cycles the line has differed from the level
  } filter_state_t;

  localparam filter_state_t RESET_STATE = '{sampled: 1'b0, level: 1'b1, count: '0};

  filter_state_t state_r;
  filter_state_t state_nxt;
  logic          change;

  fv_tmr_reg #(
      .WIDTH      ($bits(filter_state_t)),
      .RESET_VALUE(RESET_STATE)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (state_nxt),
      .o_q       (state_r),
      .o_mismatch(o_mismatch)
  );

  // A change passes once the line has held its new value for STABLE_CYCLES cycles.
  assign change = state_r.sampled && (i_line != state_r.level) &&
      (state_r.count == COUNT_W'(STABLE_CYCLES - 1));

  // The first cycle after reset takes the line as the level without an edge, so a line that is
  // already low when reset ends is not seen as falling.
  always_comb begin
    state_nxt = state_r;
    state_nxt.sampled = 1'b1;
    if (!state_r.sampled) begin
      state_nxt.level = i_line;
    end else if (i_line == state_r.level || change) begin
      state_nxt.count = '0;
    end else begin
      state_nxt.count = state_r.count + 1'b1;
    end
    if (change) begin
      state_nxt.level = i_line;
    end
  end

  assign o_level = state_r.level;
  assign o_rise  = change && i_line;
  assign o_fall  = change && !i_line;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_tmr_n != '1)
    int'(state_r.count) < STABLE_CYCLES);

  a_no_edge_after_reset :
  assert property (@(posedge i_clk) i_rst_tmr_n == '0 |=> !o_rise && !o_fall);
`endif

endmodule
