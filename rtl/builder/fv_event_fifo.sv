// Event FIFO of one quadrant with its oldest entry held in a register.
module fv_event_fifo (
    input  logic                                         i_clk,
    // The voted reset only qualifies the assertions, so synthesis leaves it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                         i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                         i_write,
    input  fv_pkg::event_word_t                          i_wdata,
    input  logic                                         i_pop,
    output fv_pkg::event_word_t                          o_head,
    output logic                                         o_empty,
    output logic                                         o_mismatch
);

  import fv_pkg::*;

  typedef struct packed {
    logic [EVENT_CREDIT_W-1:0] write_pointer;
    logic [EVENT_CREDIT_W-1:0] read_pointer;
  } pointers_t;

  pointers_t                        pointers_r;
  pointers_t                        pointers_nxt;
  logic                             full;
  logic                             write;
  logic        [EVENT_CREDIT_W-1:0] read_next;
  logic                             one_left;
  event_word_t                      next_entry;
  event_word_t                      head_r;
  event_word_t                      head_nxt;
  logic                             head_load;

  // POINTERS
  assign o_empty = (pointers_r.write_pointer == pointers_r.read_pointer);
  assign full = (pointers_r.write_pointer[EVENT_PTR_W-1:0] == pointers_r.read_pointer[EVENT_PTR_W-1:0])
      && (pointers_r.write_pointer[EVENT_PTR_W] != pointers_r.read_pointer[EVENT_PTR_W]);

  // Writes are credit based, so a write into a full FIFO is a sender fault; it is dropped here
  // to keep the pointers consistent, and the assertion below reports it.
  assign write = i_write && !full;

  always_comb begin
    pointers_nxt = pointers_r;
    if (write) begin
      pointers_nxt.write_pointer = pointers_r.write_pointer + 1'b1;
    end
    if (i_pop) begin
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
  // The array is read one entry ahead, so a pop only steers the head register and the reader
  // can take an entry every cycle.
  assign read_next = pointers_r.read_pointer + 1'b1;
  assign one_left  = (pointers_r.write_pointer == read_next);

  fv_ram_flop #(
      .DEPTH      (EVENT_DEPTH),
      .WIDTH      (EVENT_WORD_W),
      .READ_PORTS (1),
      .WRITE_PORTS(1)
  ) u_storage (
      .i_clk          (i_clk),
      .i_write        (write),
      .i_write_address(pointers_r.write_pointer[EVENT_PTR_W-1:0]),
      .i_wdata        (i_wdata),
      .i_read_address (read_next[EVENT_PTR_W-1:0]),
      .o_rdata        (next_entry)
  );

  // HEAD REGISTER
  always_comb begin
    head_load = 1'b0;
    head_nxt  = next_entry;
    if (i_pop && !one_left) begin
      head_load = 1'b1;
    end else if ((i_pop || o_empty) && write) begin
      // the write lands on the entry that becomes the head
      head_load = 1'b1;
      head_nxt  = i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= head_nxt;
    end
  end

  assign o_head = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_head_matches_storage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_empty |-> (head_r == u_storage.memory[pointers_r.read_pointer[EVENT_PTR_W-1:0]]));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_write, i_pop}));
`endif

endmodule
