// Registered view of the trigger FIFO head for the event builder.
module fv_trigger_head
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_run,
    input  timebase_t                          i_timebase,
    input  logic                               i_valid,
    input  logic          [TRIGGER_SLOT_W-1:0] i_slot,
    input  trigger_word_t                      i_word,
    output trigger_head_t                      o_head,
    input  logic                               i_head_pop,
    output logic                               o_pop,
    output logic                               o_pop_expired,
    output logic                               o_pop_uncorrectable
);

  trigger_entry_t entry;
  logic           corrected;
  logic           uncorrectable;
  logic           record;
  trigger_head_t  head_nxt;
  trigger_head_t  head_r;

  fv_secded_dec #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_decode (
      .i_data         (i_word.data),
      .i_code         (i_word.code),
      .o_data         (entry),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // The sweep counts and repairs errors, so the head only uses the corrected word.
  logic unused_corrected;
  assign unused_corrected = corrected;

  assign record = !uncorrectable && (entry.kind == ENTRY_OVERFLOW);

  // HEAD FIELDS
  always_comb begin
    head_nxt              = '0;
    head_nxt.valid        = i_valid;
    head_nxt.slot         = i_slot;
    head_nxt.overflow     = record;
    head_nxt.entry_error  = uncorrectable;
    head_nxt.trigger_type = entry.trigger_type;
    head_nxt.l1id         = entry.l1id;
    if (record) begin
      head_nxt.count        = entry.bcid;
      head_nxt.count_ec0    = {entry.window_before[WINDOW_W-1:1], entry.tag};
      head_nxt.ec0_overflow = entry.window_before[0];
      head_nxt.closed       = 1'b1;
    end else begin
      head_nxt.bcid = entry.bcid;
      head_nxt.tag = entry.tag;
      head_nxt.window_before = entry.window_before;
      head_nxt.window_after = entry.window_after;
      head_nxt.expired = !uncorrectable && entry_aged_out(i_timebase, entry);
      head_nxt.closed = uncorrectable || head_nxt.expired || window_closed(i_timebase, entry);
    end
  end

  // Slots never written hold unknown values after power-up, so an empty head shows zeros.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else begin
      head_r <= (i_valid && !o_pop) ? head_nxt : '0;
    end
  end

  assign o_head = head_r;
  assign o_pop = i_run && i_head_pop && head_r.valid;
  assign o_pop_expired = o_pop && head_r.expired;
  assign o_pop_uncorrectable = o_pop && head_r.entry_error;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_closed_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_pop |-> (head_r.valid && head_r.closed));

  a_closed_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r.closed |-> head_r.valid);

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_head_pop));
`endif

endmodule
