// Proof wrapper for the ring-buffer manager against any index response.
module formal_ring
  import fv_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_release_n,
    input timebase_t                         i_timebase,
    input config_t                           i_config,
    input logic            [  LATENCY_W-1:0] i_latency,
    input logic                              i_write_valid,
    input hit_codeword_t                     i_write_codeword,
    input logic                              i_retire_done,
    input index_response_t                   i_retire_response,
    input logic                              i_hold_valid,
    input logic            [      TAG_W-1:0] i_hold_tag,
    input logic                              i_guard_valid,
    input logic            [      TAG_W-1:0] i_guard_tag,
    input logic                              i_read_valid,
    input logic            [RING_ADDR_W-1:0] i_read_address,
    input logic            [RING_ADDR_W-1:0] i_watch
);

  localparam logic [RING_PTR_W-1:0] RING_SIZE = RING_PTR_W'(RING_DEPTH);

  logic          [ RING_PTR_W-1:0] write_pointer;
  logic          [ RING_PTR_W-1:0] retire_pointer;
  logic          [      TAG_W-1:0] retire_crossing;
  logic                            retire_request;
  logic          [      TAG_W-1:0] retire_tag;
  logic                            read_ready;
  logic                            read_data_valid;
  hit_codeword_t                   read_data;
  loss_range_t   [LOSS_RANGES-1:0] drop_ranges;
  logic                            ring_low;
  count_steps_t                    count_steps;

  fv_ring_manager u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rst_tmr_n      ({TMR_COPIES{i_rst_n}}),
      .i_release_tmr_n  ({TMR_COPIES{i_release_n}}),
      .i_timebase       (i_timebase),
      .i_config         (i_config),
      .i_latency        (i_latency),
      .i_write_valid    (i_write_valid),
      .i_write_codeword (i_write_codeword),
      .o_write_pointer  (write_pointer),
      .o_retire_pointer (retire_pointer),
      .o_retire_crossing(retire_crossing),
      .o_retire_request (retire_request),
      .o_retire_tag     (retire_tag),
      .i_retire_done    (i_retire_done),
      .i_retire_response(i_retire_response),
      .i_hold_valid     (i_hold_valid),
      .i_hold_tag       (i_hold_tag),
      .i_guard_valid    (i_guard_valid),
      .i_guard_tag      (i_guard_tag),
      .i_read_valid     (i_read_valid),
      .i_read_address   (i_read_address),
      .o_read_ready     (read_ready),
      .o_read_data_valid(read_data_valid),
      .o_read_data      (read_data),
      .o_drop_ranges    (drop_ranges),
      .o_ring_low       (ring_low),
      .o_count_steps    (count_steps)
  );

  // ENVIRONMENT
  // The release chains lead the reset by one cycle, as at the end of the reset chains, so the run
  // flag follows the reset after the first cycle. The index answers only a pending request, with
  // any pointer and flags. One ring address, chosen freely and then held, is watched.
  logic [RING_ADDR_W-1:0] watch;
  logic [RING_ADDR_W-1:0] watch_r;

  assign watch = i_watch;

  always_ff @(posedge i_clk) begin
    watch_r <= watch;
  end

  logic started_r = 1'b0;
  logic release_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    release_r <= i_release_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n == release_r);
    end
    assume (!i_retire_done || retire_request);
    if (started_r) begin
      assume (i_watch == watch_r);
    end
  end

  // POINTER STEPS
  logic [RING_PTR_W-1:0] occupancy;
  logic [RING_PTR_W-1:0] occupancy_nxt;
  logic [RING_PTR_W-1:0] retire_step;
  logic                  write_accept;

  assign occupancy     = write_pointer - retire_pointer;
  assign occupancy_nxt = u_dut.write_pointer_nxt - u_dut.retire_pointer_nxt;
  assign retire_step   = u_dut.retire_pointer_nxt - retire_pointer;
  assign write_accept  = u_dut.write_accept;

  // WATCHED ADDRESS
  // The watched address is live from its write until the retire pointer moves past it.
  logic [RING_ADDR_W-1:0] watch_offset;
  logic                   watch_written;
  logic                   watch_released;
  logic                   watch_live_r;

  assign watch_offset   = watch - retire_pointer[RING_ADDR_W-1:0];
  assign watch_written  = write_accept && (write_pointer[RING_ADDR_W-1:0] == watch);
  assign watch_released = RING_PTR_W'(watch_offset) < retire_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_live_r <= 1'b0;
    end else begin
      watch_live_r <= (watch_live_r && !watch_released) || watch_written;
    end
  end

  // HELPER INVARIANTS
  // The full flag is a register beside the write pointer, and induction needs its tie to the
  // pointers stated.
  always_comb begin
    if (started_r) begin
      assert (u_dut.run == i_rst_n);
    end
    if (started_r && i_rst_n) begin
      assert (u_dut.ring_full == (occupancy == RING_SIZE));
    end
  end

  // RING PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (occupancy <= RING_SIZE);
      assert (retire_step <= occupancy);
      assert (occupancy_nxt <= occupancy + RING_PTR_W'(write_accept));
      assert (!(watch_written && watch_live_r));
      assert (watch_live_r == (RING_PTR_W'(watch_offset) < occupancy));
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (watch_live_r && watch_released);
    end
  end

endmodule
