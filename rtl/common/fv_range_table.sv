// Triplicated table of lost-tag ranges that leave once retirement has passed them.
module fv_range_table
  import fv_pkg::*;
(
    input  logic                          i_clk,
    // The ranges take the per-copy resets, and only the assertions read the voted one.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic        [      TAG_W-1:0] i_tag,              // current crossing
    input  logic        [      TAG_W-1:0] i_retire_crossing,
    input  logic                          i_apply,            // leave and clip in this cycle
    input  logic                          i_loss_valid,
    input  logic        [      TAG_W-1:0] i_loss_tag,
    output loss_range_t [LOSS_RANGES-1:0] o_ranges,
    output logic                          o_mismatch
);

  localparam int ENTRY_W = $clog2(LOSS_RANGES);

  // TRIPLICATED TABLE
  // One flipped valid bit would lose a loss flag, so the whole table is voted, the registered
  // compare results included. The leaving limit, the retire crossing less D, is registered on
  // entry, compared in the next cycle, and the leave and clip results are applied in the cycle
  // after that. A range therefore leaves up to two cycles after its limit was presented, which
  // only over-covers.
  typedef struct packed {
    loss_range_t [LOSS_RANGES-1:0] range;
    logic [LOSS_RANGES-1:0]        leave;       // last tag was older than clip_limit
    logic [LOSS_RANGES-1:0]        clip;        // first tag was older than clip_limit
    logic [TAG_W-1:0]              clip_limit;
    logic [ENTRY_W-1:0]            newest;
    logic [TAG_W-1:0]              limit;
  } table_t;

  table_t table_r;
  table_t table_nxt;

  fv_tmr_reg #(
      .WIDTH($bits(table_t))
  ) u_table (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (table_nxt),
      .o_q       (table_r),
      .o_mismatch(o_mismatch)
  );

  // AGES
  // Ages count from the tag of the last cycle, the cycle in which the stored limit was taken,
  // because the new tag arrives late through its vote. Every tag compared here is older than
  // both tags, so the order of the ages is the same.
  logic [TAG_W-1:0] last_tag_r;
  logic [TAG_W-1:0] limit_age;
  logic [TAG_W-1:0] loss_age;

  always_ff @(posedge i_clk) begin
    last_tag_r <= i_tag;
  end

  assign limit_age = tag_age(last_tag_r, table_r.limit);
  assign loss_age  = tag_age(last_tag_r, i_loss_tag);

  // LEAVING AND CLIPPING
  loss_range_t [LOSS_RANGES-1:0]            kept;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] first_age;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] kept_first_age;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] last_age;
  logic        [LOSS_RANGES-1:0]            covered;
  logic        [LOSS_RANGES-1:0]            leave;
  logic        [LOSS_RANGES-1:0]            clip;

  always_comb begin
    for (int i = 0; i < LOSS_RANGES; i++) begin
      kept[i] = table_r.range[i];
      first_age[i] = tag_age(last_tag_r, table_r.range[i].first);
      last_age[i] = tag_age(last_tag_r, table_r.range[i].last);
      covered[i] = table_r.range[i].valid && (loss_age <= first_age[i])
          && (loss_age >= last_age[i]);

      if (i_apply && table_r.leave[i]) begin
        kept[i].valid = 1'b0;
      end else if (i_apply && table_r.clip[i]) begin
        kept[i].first = table_r.clip_limit;
      end

      kept_first_age[i] = tag_age(last_tag_r, kept[i].first);
      leave[i] = kept[i].valid && (last_age[i] > limit_age);
      clip[i] = kept[i].valid && (kept_first_age[i] > limit_age);
    end
  end

  // FREE ENTRY
  logic [LOSS_RANGES-1:0] free;
  logic [    ENTRY_W-1:0] free_index;

  always_comb begin
    free_index = '0;
    for (int i = LOSS_RANGES - 1; i >= 0; i--) begin
      free[i] = !kept[i].valid;
      if (free[i]) begin
        free_index = ENTRY_W'(i);
      end
    end
  end

  // NEW LOSS
  // A tag already covered changes nothing, and one older than the limit would leave at once. One
  // crossing past the newest range extends it, and with no entry free the newest range widens to
  // take the tag, over-covering the gap. Coverage is judged on the stored ranges, which gives the
  // same decision because whatever the applied compares remove is older than the limit.
  logic               entry;
  logic               newest_valid;
  logic [  TAG_W-1:0] newest_first_age;
  logic [  TAG_W-1:0] newest_last_age;
  logic               extend;
  logic               widen;
  logic [ENTRY_W-1:0] entry_index;

  assign entry = i_loss_valid && (loss_age <= limit_age) && (covered == '0);
  assign newest_valid = kept[table_r.newest].valid;
  assign newest_first_age = first_age[table_r.newest];
  assign newest_last_age = last_age[table_r.newest];
  assign extend = newest_valid && ({1'b0, loss_age} + 1'b1 == {1'b0, newest_last_age});
  assign widen = newest_valid && (free == '0);
  assign entry_index = (extend || widen) ? table_r.newest : free_index;

  always_comb begin
    table_nxt.range      = kept;
    table_nxt.leave      = leave;
    table_nxt.clip       = clip;
    table_nxt.clip_limit = table_r.limit;
    table_nxt.newest     = table_r.newest;
    table_nxt.limit      = i_retire_crossing - TAG_W'(READOUT_DELAY);

    if (entry && (extend || widen)) begin
      if (loss_age > newest_first_age) begin
        table_nxt.range[table_r.newest].first = i_loss_tag;
      end
      if (loss_age < newest_last_age) begin
        table_nxt.range[table_r.newest].last = i_loss_tag;
      end
    end else if (entry) begin
      table_nxt.range[free_index] = '{valid: 1'b1, first: i_loss_tag, last: i_loss_tag};
      table_nxt.newest = free_index;
    end

    // The compares saw the entry before this write, so they are not applied to it.
    if (entry) begin
      table_nxt.leave[entry_index] = 1'b0;
      table_nxt.clip[entry_index]  = 1'b0;
    end
  end

  assign o_ranges = table_r.range;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [TAG_W-1:0] clip_limit_age;
  assign clip_limit_age = tag_age(last_tag_r, table_r.clip_limit);

  for (genvar i = 0; i < LOSS_RANGES; i++) begin : g_check
    a_first_not_newer :
    assert property (table_r.range[i].valid |-> (first_age[i] >= last_age[i]));

    a_leaves_behind_limit :
    assert property ((i_apply && table_r.range[i].valid && table_r.leave[i])
        |-> (last_age[i] > clip_limit_age));

    a_clips_behind_limit :
    assert property ((i_apply && table_r.range[i].valid && table_r.clip[i])
        |-> (first_age[i] > clip_limit_age));
  end

  a_loss_entered :
  assert property (entry |=> table_r.range[table_r.newest].valid);

  a_loss_known :
  assert property (!$isunknown(i_loss_valid));

  a_loss_tag_known :
  assert property (i_loss_valid |-> !$isunknown(i_loss_tag));
`endif

endmodule
