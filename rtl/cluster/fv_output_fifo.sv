// Output item FIFO of the clusterer, flops with triplicated pointers.
module fv_output_fifo
  import fv_cluster_pkg::*;
(
    input  logic                               i_clk,
    // The voted reset only qualifies the assertions, so synthesis leaves it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                               i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                               i_push,
    input  out_item_t                          i_item,
    output logic                               o_full,
    output logic                               o_empty,
    output logic                               o_valid,
    output out_item_t                          o_item,
    input  logic                               i_ready,
    output logic                               o_mismatch
);

  localparam int ADDR_W = OUTPUT_FIFO_PTR_W - 1;

  typedef struct packed {
    logic [OUTPUT_FIFO_PTR_W-1:0] write_pointer;
    logic [OUTPUT_FIFO_PTR_W-1:0] read_pointer;
  } pointers_t;

  pointers_t pointers_r;
  pointers_t pointers_nxt;
  logic      push;
  logic      pop;

  // POINTERS
  assign o_empty = (pointers_r.write_pointer == pointers_r.read_pointer);
  assign o_full = (pointers_r.write_pointer[ADDR_W-1:0] == pointers_r.read_pointer[ADDR_W-1:0])
      && (pointers_r.write_pointer[ADDR_W] != pointers_r.read_pointer[ADDR_W]);

  // A push into a full FIFO is a writer fault and is dropped to keep the pointers consistent.
  assign push = i_push && !o_full;
  assign pop = i_ready && !o_empty;

  always_comb begin
    pointers_nxt = pointers_r;
    if (push) begin
      pointers_nxt.write_pointer = pointers_r.write_pointer + 1'b1;
    end
    if (pop) begin
      pointers_nxt.read_pointer = pointers_r.read_pointer + 1'b1;
    end
  end

  fv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (pointers_nxt),
      .o_q       (pointers_r),
      .o_mismatch(o_mismatch)
  );

  // STORAGE
  fv_ram_flop #(
      .DEPTH      (OUTPUT_FIFO_DEPTH),
      .WIDTH      ($bits(out_item_t)),
      .READ_PORTS (1),
      .WRITE_PORTS(1)
  ) u_storage (
      .i_clk          (i_clk),
      .i_write        (push),
      .i_write_address(pointers_r.write_pointer[ADDR_W-1:0]),
      .i_wdata        (i_item),
      .i_read_address (pointers_r.read_pointer[ADDR_W-1:0]),
      .o_rdata        (o_item)
  );

  assign o_valid = !o_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_item_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_item
  )));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_ready}));
`endif

endmodule
