// Short hit FIFO between one column bus and the quadrant merge.
module fv_column_fifo #(
    parameter int DEPTH = 4
) (
    input  logic                                         i_clk,
    // The pointers take the per-copy resets, and only the assertions read the voted one.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                         i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                         i_push,
    input  fv_pkg::column_hit_t                          i_push_hit,
    output logic                                         o_full,
    output logic                                         o_empty,
    output fv_pkg::column_hit_t                          o_head,
    input  logic                                         i_pop,
    input  logic                                         i_late_check,
    input  logic                [   fv_pkg::STAMP_W-1:0] i_late_stamp,
    output logic                                         o_late_match,
    output logic                                         o_mismatch
);

  import fv_pkg::*;

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int POINTER_W = ADDR_W + 1;
  localparam int HIT_BITS = $bits(column_hit_t);

  logic        [POINTER_W-1:0]               write_pointer_r;
  logic        [POINTER_W-1:0]               write_pointer_nxt;
  logic        [POINTER_W-1:0]               read_pointer_r;
  logic        [POINTER_W-1:0]               read_pointer_nxt;
  logic        [POINTER_W-1:0]               occupancy;
  logic        [    DEPTH-1:0][  ADDR_W-1:0] entry_address;
  logic        [    DEPTH-1:0][HIT_BITS-1:0] entry_data;
  column_hit_t [    DEPTH-1:0]               entry;
  logic        [    DEPTH-1:0]               occupied;
  logic        [    DEPTH-1:0]               entry_late;

  // POINTERS
  assign occupancy = write_pointer_r - read_pointer_r;
  assign o_full    = (occupancy == POINTER_W'(DEPTH));
  assign o_empty   = (occupancy == '0);

  assign write_pointer_nxt = write_pointer_r + POINTER_W'(i_push);
  assign read_pointer_nxt  = read_pointer_r + POINTER_W'(i_pop);

  fv_tmr_reg #(
      .WIDTH(2 * POINTER_W)
  ) u_pointers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       ({write_pointer_nxt, read_pointer_nxt}),
      .o_q       ({write_pointer_r, read_pointer_r}),
      .o_mismatch(o_mismatch)
  );

  // STORAGE
  // Every entry has its own read port for the lateness check.
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    assign entry_address[index] = ADDR_W'(index);
    assign entry[index]         = entry_data[index];
  end

  fv_ram_flop #(
      .DEPTH      (DEPTH),
      .WIDTH      (HIT_BITS),
      .READ_PORTS (DEPTH),
      .WRITE_PORTS(1)
  ) u_storage (
      .i_clk          (i_clk),
      .i_write        (i_push),
      .i_write_address(write_pointer_r[ADDR_W-1:0]),
      .i_wdata        (i_push_hit),
      .i_read_address (entry_address),
      .o_rdata        (entry_data)
  );

  assign o_head = entry[read_pointer_r[ADDR_W-1:0]];

  // LATENESS CHECK
  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      logic [ADDR_W-1:0] offset;
      offset            = ADDR_W'(index) - read_pointer_r[ADDR_W-1:0];
      occupied[index]   = {1'b0, offset} < occupancy;
      entry_late[index] = occupied[index] && (entry[index].stamp == i_late_stamp);
    end
  end

  assign o_late_match = i_late_check && (entry_late != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= POINTER_W'(DEPTH));

  initial begin
    if (DEPTH != (1 << ADDR_W)) $error("fv_column_fifo: DEPTH must be a power of two");
  end
`endif

endmodule
