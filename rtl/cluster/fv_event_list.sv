// Event list of the event store: boundary entries in flops with a checked head register.
module fv_event_list
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter int DEPTH = BOUNDARY_DEPTH
) (
    input  logic                                i_clk,
    // The voted reset only qualifies the assertions, so synthesis leaves it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [    TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                i_push,
    input  boundary_t                           i_push_entry,
    output logic           [BOUNDARY_PTR_W-1:0] o_free_entries,
    output logic                                o_empty,
    output logic                                o_head_valid,
    output boundary_head_t                      o_head,
    input  logic                                i_pop,
    output logic                                o_mismatch
);

  localparam int PTR_W = $clog2(DEPTH) + 1;  // address and wrap bit
  localparam int SLOT_W = PTR_W - 1;
  localparam logic [PTR_W-1:0] ENTRIES = PTR_W'(DEPTH);

  typedef struct packed {
    boundary_t                  data;
    logic [BOUNDARY_CODE_W-1:0] code;
  } slot_t;

  typedef struct packed {
    logic [PTR_W-1:0] write;
    logic [PTR_W-1:0] read;
    logic             head_valid;  // head register holds the entry at read
  } pointers_t;

  pointers_t pointers_r;
  pointers_t pointers_nxt;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] read_next;
  logic full;
  logic push;
  logic pop;
  logic [BOUNDARY_CODE_W-1:0] push_code;
  slot_t boundary_slot_r[DEPTH]  /* verilator public_flat_rw */;
  slot_t current_slot;
  slot_t following_slot;
  slot_t head_slot;
  boundary_head_t head_r;
  boundary_head_t head_nxt;
  // A single error is corrected in the head only, and the slot keeps it until it is written again.
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (pointers_nxt),
      .o_q       (pointers_r),
      .o_mismatch(o_mismatch)
  );

  // POINTERS
  assign used = pointers_r.write - pointers_r.read;
  assign full = (used == ENTRIES);
  assign o_empty = (used == '0);
  assign o_free_entries = BOUNDARY_PTR_W'(ENTRIES - used);
  assign read_next = pointers_r.read + PTR_W'(1);

  // A push into a full list is a fault of the store; it is refused here to keep the pointers
  // consistent, and the assertion below reports it.
  assign push = i_push && !full;
  assign pop = i_pop && pointers_r.head_valid;

  // The head register is valid only for entries written before this cycle, so a push onto an
  // empty list is shown one cycle after it lands.
  always_comb begin
    pointers_nxt = pointers_r;
    if (push) begin
      pointers_nxt.write = pointers_r.write + PTR_W'(1);
    end
    if (pop) begin
      pointers_nxt.read       = read_next;
      pointers_nxt.head_valid = (pointers_r.write != read_next);
    end else begin
      pointers_nxt.head_valid = !o_empty;
    end
  end

  // ENTRIES
  fv_secded_enc #(
      .DATA_W(BOUNDARY_DATA_W)
  ) u_encode (
      .i_data(i_push_entry),
      .o_code(push_code)
  );

  always_ff @(posedge i_clk) begin
    if (push) begin
      boundary_slot_r[pointers_r.write[SLOT_W-1:0]] <= '{data: i_push_entry, code: push_code};
    end
  end

  // HEAD
  // Both candidates are read from the array, and the pop only picks one ahead of the decoder.
  // The head register is loaded in every cycle, so an upset in the array shows on the head one
  // cycle later.
  assign current_slot = boundary_slot_r[pointers_r.read[SLOT_W-1:0]];
  assign following_slot = boundary_slot_r[read_next[SLOT_W-1:0]];
  assign head_slot = pop ? following_slot : current_slot;

  fv_secded_dec #(
      .DATA_W(BOUNDARY_DATA_W)
  ) u_check (
      .i_data         (head_slot.data),
      .i_code         (head_slot.code),
      .o_data         (head_nxt.entry),
      .o_corrected    (head_corrected),
      .o_uncorrectable(head_nxt.uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_head_valid = pointers_r.head_valid;
  assign o_head = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full);

  a_no_pop_without_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> pointers_r.head_valid);

  a_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= ENTRIES);

  a_head_only_when_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_r.head_valid |-> !o_empty);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));
`endif

endmodule
