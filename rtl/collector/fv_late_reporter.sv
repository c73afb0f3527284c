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
    input  logic              [  fv_pkg::TAG_W-1:0] i_drop_tag,
    output logic                                    o_late_valid,
    output logic              [  fv_pkg::TAG_W-1:0] o_late_tag
);

  import fv_pkg::*;

  localparam int STAMPS = 1 << STAMP_W;

  logic [ STAMPS-1:0] pending_r;
  logic [ STAMPS-1:0] pending_nxt;
  logic [ STAMPS-1:0] reported_r;
  logic [ STAMPS-1:0] reported_nxt;
  logic [ STAMPS-1:0] passed_over;
  logic [ STAMPS-1:0] pending_by_age;
  logic [ STAMPS-1:0] oldest_reversed;
  logic [STAMP_W-1:0] oldest_age;
  logic [STAMP_W-1:0] now_stamp;
  logic [STAMP_W-1:0] last_late_age_r;
  logic               last_check_valid_r;
  logic               held_valid_r;
  logic               held_valid_nxt;
  logic [  TAG_W-1:0] held_tag_r;
  logic               emit;
  logic               load;

  assign now_stamp = i_timebase.tag[STAMP_W-1:0];

  // PASSED-OVER CROSSINGS
  // A lowered late bound moves the late tag on by more than one crossing. The crossings in between
  // are reported without a check, because the column readout has already discarded their hits.
  always_comb begin
    for (int stamp = 0; stamp < STAMPS; stamp++) begin
      logic [STAMP_W-1:0] age;
      age = now_stamp - STAMP_W'(stamp);
      passed_over[stamp] = i_check && last_check_valid_r && (age > i_late_age)
          && (age <= last_late_age_r);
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
  // Pending tags are kept by stamp and served oldest first, so none can age past the stamp range.
  always_comb begin
    for (int age = 0; age < STAMPS; age++) begin
      pending_by_age[STAMPS-1-age] = pending_r[now_stamp-STAMP_W'(age)];
    end
  end

  assign oldest_reversed = pending_by_age & (~pending_by_age + STAMPS'(1));

  always_comb begin
    oldest_age = '0;
    for (int index = 0; index < STAMPS; index++) begin
      if (oldest_reversed[index]) begin
        oldest_age = oldest_age | STAMP_W'(STAMPS - 1 - index);
      end
    end
  end

  // OUTPUT
  // The cycle after a lateness check carries its result. A pending tag goes out in any other cycle.
  assign emit = held_valid_r && !(i_check_slot && i_check_late);
  assign load = (pending_r != '0) && (!held_valid_r || emit);

  assign o_late_valid = (i_check_slot && i_check_late) || held_valid_r;
  assign o_late_tag = (i_check_slot && i_check_late) ? i_check_tag : held_tag_r;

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
      held_tag_r <= i_timebase.tag - TAG_W'(oldest_age);
    end
  end

  // TAG BOOK
  // A stamp is recycled at the start of its crossing, when the tag it stood for turns 64 old.
  always_comb begin
    pending_nxt  = pending_r;
    reported_nxt = reported_r;
    if (load) begin
      pending_nxt[now_stamp-oldest_age]  = 1'b0;
      reported_nxt[now_stamp-oldest_age] = 1'b1;
    end
    if (i_check_slot && i_check_late) begin
      pending_nxt[i_check_tag[STAMP_W-1:0]]  = 1'b0;
      reported_nxt[i_check_tag[STAMP_W-1:0]] = 1'b1;
    end
    pending_nxt = pending_nxt | (passed_over & ~reported_nxt);
    if (i_drop_valid && !reported_nxt[i_drop_tag[STAMP_W-1:0]]) begin
      pending_nxt[i_drop_tag[STAMP_W-1:0]] = 1'b1;
    end
    if (i_timebase.phase0) begin
      pending_nxt[now_stamp]  = 1'b0;
      reported_nxt[now_stamp] = 1'b0;
    end
  end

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

  a_oldest_pending_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> pending_r[now_stamp-oldest_age]);

  a_no_pending_tag_expires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timebase.phase0 |-> !pending_r[now_stamp]);
`endif

endmodule
