// Late-tag reports of one quadrant: lateness check results, passed-over crossings and drops.
module fv_late_reporter (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Only the phase and the tag are used.
    // verilator lint_off UNUSEDSIGNAL
    input  fv_pkg::timebase_t                       i_timebase,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    i_check,
    input  logic              [fv_pkg::STAMP_W-1:0] i_late_age,
    input  logic                                    i_check_slot,
    input  logic                                    i_check_late,
    input  logic              [  fv_pkg::TAG_W-1:0] i_check_tag,
    input  logic                                    i_drop_valid,
    // The assertions read the whole drop tag.
    // verilator lint_off UNUSEDSIGNAL
    input  logic              [  fv_pkg::TAG_W-1:0] i_drop_tag,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    o_late_valid,
    output logic              [  fv_pkg::TAG_W-1:0] o_late_tag
);

  import fv_pkg::*;

  localparam int STAMPS = 1 << STAMP_W;

  logic [ STAMPS-1:0] pending_r;
  logic [ STAMPS-1:0] pending_nxt;
  logic [ STAMPS-1:0] reported_r;
  logic [ STAMPS-1:0] reported_nxt;
  logic [ STAMPS-1:0] pending_kept;
  logic [ STAMPS-1:0] reported_kept;
  logic [ STAMPS-1:0] passed_over;
  logic [ STAMPS-1:0] oldest;
  logic [ STAMPS-1:0] served;
  logic [ STAMPS-1:0] checked;
  logic [ STAMPS-1:0] dropped;
  logic [STAMP_W-1:0] oldest_age;
  logic [STAMP_W-1:0] check_age;
  logic [STAMP_W-1:0] drop_age;
  logic [  TAG_W-1:0] last_tag_r;
  logic [STAMP_W-1:0] last_late_age_r;
  logic               last_check_valid_r;
  logic               held_valid_r;
  logic               held_valid_nxt;
  logic [  TAG_W-1:0] held_tag_r;
  logic               check_report;
  logic               emit;
  logic               load;

  // Isolates the highest set bit. The OR of the higher bits is built in doubling spans, because
  // synthesis otherwise leaves a gate chain as long as the vector.
  function automatic logic [STAMPS-1:0] highest_set(input logic [STAMPS-1:0] bits);
    logic [STAMPS-1:0] above;
    above = bits >> 1;
    for (int span = 1; span < STAMPS; span = span * 2) begin
      above = above | (above >> span);
    end
    return bits & ~above;
  endfunction

  // AGE BOOK
  // The book holds one bit per age, counted from the tag of the last cycle, so that nothing in it
  // waits for the new tag. It moves up by one in a strobe cycle, and the tag turning 64 old leaves
  // at the top, which recycles its stamp.
  always_ff @(posedge i_clk) begin
    last_tag_r <= i_timebase.tag;
  end

  assign check_report = i_check_slot && i_check_late;
  assign check_age    = last_tag_r[STAMP_W-1:0] - i_check_tag[STAMP_W-1:0];
  assign drop_age     = last_tag_r[STAMP_W-1:0] - i_drop_tag[STAMP_W-1:0];

  // PASSED-OVER CROSSINGS
  // A lowered late bound moves the late tag on by more than one crossing. The crossings in between
  // are reported without a check, because the column readout has already discarded their hits.
  // The check comes in a strobe cycle, when the book runs one crossing behind.
  always_comb begin
    for (int age = 0; age < STAMPS; age++) begin
      passed_over[age] = i_check && last_check_valid_r && (STAMP_W'(age) >= i_late_age)
          && (STAMP_W'(age) < last_late_age_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_check_valid_r <= 1'b0;
    end else if (i_check) begin
      last_check_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_check) begin
      last_late_age_r <= i_late_age;
    end
  end

  // OLDEST PENDING TAG
  // Pending tags are served oldest first, so none can age past the stamp range.
  assign oldest = highest_set(pending_r);

  always_comb begin
    oldest_age = '0;
    for (int age = 0; age < STAMPS; age++) begin
      if (oldest[age]) begin
        oldest_age = oldest_age | STAMP_W'(age);
      end
    end
  end

  // OUTPUT
  // The cycle after a lateness check carries its result. A pending tag goes out in any other cycle.
  assign emit = held_valid_r && !check_report;
  assign load = (pending_r != '0) && (!held_valid_r || emit);

  assign o_late_valid = check_report || held_valid_r;
  assign o_late_tag = check_report ? i_check_tag : held_tag_r;

  assign held_valid_nxt = load || (held_valid_r && !emit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else begin
      held_valid_r <= held_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      held_tag_r <= last_tag_r - TAG_W'(oldest_age);
    end
  end

  // BOOK UPDATE
  // A tag served, checked or already reported is not set pending again by a drop or a
  // passed-over crossing.
  assign served = load ? oldest : '0;

  always_comb begin
    for (int age = 0; age < STAMPS; age++) begin
      checked[age] = check_report && (check_age == STAMP_W'(age));
      dropped[age] = i_drop_valid && (drop_age == STAMP_W'(age));
    end
  end

  assign reported_kept = reported_r | served | checked;
  assign pending_kept  = ~served & ~checked & (pending_r | ((passed_over | dropped) & ~reported_r));
  assign reported_nxt  = i_timebase.phase0 ? (reported_kept << 1) : reported_kept;
  assign pending_nxt   = i_timebase.phase0 ? (pending_kept << 1) : pending_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= '0;
      reported_r <= '0;
    end else begin
      pending_r  <= pending_nxt;
      reported_r <= reported_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TAG_W-1:0] late_age;
  assign late_age = tag_age(i_timebase.tag, o_late_tag);

  a_late_tag_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_late_valid |-> (late_age > TAG_W'(READOUT_DELAY)) && (late_age < TAG_W'(STAMPS)));

  a_drop_tag_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> (tag_age(
      i_timebase.tag, i_drop_tag
  ) > TAG_W'(READOUT_DELAY)) && (tag_age(
      i_timebase.tag, i_drop_tag
  ) < TAG_W'(STAMPS / 2)));

  a_tag_steps_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (i_timebase.tag == last_tag_r + TAG_W'(i_timebase.phase0)));

  a_check_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> i_timebase.phase0);

  a_oldest_pending_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> $onehot(oldest & pending_r));

  a_no_pending_tag_expires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timebase.phase0 |-> !pending_r[STAMPS-1]);
`endif

endmodule
