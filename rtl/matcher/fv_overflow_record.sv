// Overflow record for triggers that find the trigger FIFO full.
module fv_overflow_record
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                            i_clk,
    // The voted reset only qualifies the assertions, so synthesis leaves it unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                            i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                            i_run,
    input  logic                            i_trigger_valid,
    input  logic           [           1:0] i_trigger_type,
    input  logic           [    L1ID_W-1:0] i_l1id,
    input  logic                            i_ec0,
    input  logic                            i_entry_free,
    output logic                            o_waiting,
    output logic                            o_absorb,
    output logic                            o_place,
    output trigger_entry_t                  o_entry,
    output logic                            o_ec0_overflow,   // pulse
    output logic                            o_mismatch
);

  localparam logic [RECORD_COUNT_W-1:0] COUNT_MAX = '1;

  overflow_record_t record_r;
  overflow_record_t record_nxt;
  overflow_record_t joined;
  // The valid and EC0-seen bits of the placed view are read by an assertion only.
  /* verilator lint_off UNUSEDSIGNAL */
  overflow_record_t placed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             trigger;
  logic             ec0;

  fv_tmr_reg #(
      .WIDTH($bits(overflow_record_t))
  ) u_record (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (record_nxt),
      .o_q       (record_r),
      .o_mismatch(o_mismatch)
  );

  assign trigger = i_run && i_trigger_valid;
  assign ec0 = i_run && i_ec0;

  // A waiting record is placed before any later trigger takes an entry, so a trigger in the
  // placing cycle joins the record to keep L1ID order.
  assign o_waiting = record_r.valid;
  assign o_place = i_run && record_r.valid && i_entry_free;
  assign o_absorb = trigger && (record_r.valid || !i_entry_free);

  // JOIN THIS CYCLE'S TRIGGER
  // An EC0 in the cycle of a trigger applies after it.
  always_comb begin
    joined = record_r;
    if (o_absorb && !record_r.valid) begin
      joined.valid        = 1'b1;
      joined.trigger_type = i_trigger_type;
      joined.first        = i_l1id;
      joined.count        = RECORD_COUNT_W'(1);
      joined.count_ec0    = '0;
      joined.ec0_seen     = 1'b0;
      joined.ec0_overflow = 1'b0;
    end else if (o_absorb && !record_r.ec0_seen && (record_r.count != COUNT_MAX)) begin
      joined.count = record_r.count + RECORD_COUNT_W'(1);
    end else if (o_absorb && record_r.ec0_seen && (record_r.count_ec0 != COUNT_MAX)) begin
      joined.count_ec0 = record_r.count_ec0 + RECORD_COUNT_W'(1);
    end
  end

  // EC0 WHILE WAITING
  assign o_ec0_overflow = ec0 && !o_place && joined.valid && joined.ec0_seen;

  always_comb begin
    record_nxt = joined;
    if (o_place) begin
      record_nxt = '0;
    end else if (ec0 && joined.valid && !joined.ec0_seen) begin
      record_nxt.ec0_seen = 1'b1;
    end else if (o_ec0_overflow) begin
      record_nxt.ec0_overflow = 1'b1;
    end
  end

  // RECORD ENTRY
  // Only a waiting record is placed, and a trigger of the placing cycle then always joins it. The
  // entry is formed on that ground without the free-entry term, which keeps that term off the
  // path through the entry encoder.
  always_comb begin
    placed = record_r;
    if (trigger && !record_r.ec0_seen && (record_r.count != COUNT_MAX)) begin
      placed.count = record_r.count + RECORD_COUNT_W'(1);
    end else if (trigger && record_r.ec0_seen && (record_r.count_ec0 != COUNT_MAX)) begin
      placed.count_ec0 = record_r.count_ec0 + RECORD_COUNT_W'(1);
    end
  end

  always_comb begin
    o_entry               = '0;
    o_entry.kind          = ENTRY_OVERFLOW;
    o_entry.trigger_type  = placed.trigger_type;
    o_entry.l1id          = placed.first;
    o_entry.bcid          = placed.count;
    o_entry.tag           = placed.count_ec0[TAG_W-1:0];
    o_entry.window_before = {placed.count_ec0[RECORD_COUNT_W-1:TAG_W], placed.ec0_overflow};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_place_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place |-> record_r.valid);

  a_record_counts_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_r.valid |-> (record_r.count != '0));

  a_placed_entry_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place |-> (placed == joined));

  a_placed_record_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place |=> !record_r.valid);

  a_no_second_count_without_ec0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (record_r.valid && !record_r.ec0_seen) |-> (record_r.count_ec0 == '0));
`endif

endmodule
