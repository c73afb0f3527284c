// Pointer and overwrite properties of the ring-buffer manager, bound into every ring.
module fv_ring_manager_sva
  import fv_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [RING_PTR_W-1:0] write_pointer_r,
    input logic [RING_PTR_W-1:0] write_pointer_nxt,
    input logic [RING_PTR_W-1:0] retire_pointer_r,
    input logic [RING_PTR_W-1:0] retire_pointer_nxt,
    input logic                  write_accept
);

  localparam logic [RING_PTR_W-1:0] RING_SIZE = RING_PTR_W'(RING_DEPTH);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [RING_PTR_W-1:0] occupancy;
  logic [RING_PTR_W-1:0] occupancy_nxt;
  logic [RING_PTR_W-1:0] retire_step;

  assign occupancy     = write_pointer_r - retire_pointer_r;
  assign occupancy_nxt = write_pointer_nxt - retire_pointer_nxt;
  assign retire_step   = retire_pointer_nxt - retire_pointer_r;

  // LIVE ADDRESSES
  // Every address is live from its write until the retire pointer moves past it.
  logic [RING_DEPTH-1:0] live_r;
  logic [RING_DEPTH-1:0] live_nxt;
  logic [RING_DEPTH-1:0] live_expected;

  always_comb begin
    for (int address = 0; address < RING_DEPTH; address++) begin
      logic [RING_ADDR_W-1:0] offset;
      offset = RING_ADDR_W'(address) - retire_pointer_r[RING_ADDR_W-1:0];
      live_nxt[address] = live_r[address] && !(RING_PTR_W'(offset) < retire_step);
      live_expected[address] = RING_PTR_W'(offset) < occupancy;
    end
    if (write_accept) begin
      live_nxt[write_pointer_r[RING_ADDR_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // RING PROPERTIES
  p_occupancy_within_ring :
  assert property (occupancy <= RING_SIZE);

  p_retire_not_past_write :
  assert property (retire_step <= occupancy);

  p_occupancy_steps :
  assert property (occupancy_nxt <= occupancy + RING_PTR_W'(write_accept));

  p_no_live_overwrite :
  assert property (write_accept |-> !live_r[write_pointer_r[RING_ADDR_W-1:0]]);

  p_live_between_pointers :
  assert property (live_r == live_expected);

endmodule

bind fv_ring_manager fv_ring_manager_sva u_ring_manager_sva (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .write_pointer_r   (write_pointer_r),
    .write_pointer_nxt (write_pointer_nxt),
    .retire_pointer_r  (retire_pointer_r),
    .retire_pointer_nxt(retire_pointer_nxt),
    .write_accept      (write_accept)
);
