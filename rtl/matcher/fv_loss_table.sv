// Late-loss table of one quadrant: tag ranges of hits that became late.
module fv_loss_table
  import fv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic        [      TAG_W-1:0] i_tag,              // current crossing
    input  logic                          i_phase0,
    input  logic        [      TAG_W-1:0] i_retire_crossing,
    input  logic                          i_loss_valid,
    input  logic        [      TAG_W-1:0] i_loss_tag,
    output loss_range_t [LOSS_RANGES-1:0] o_ranges,
    output logic                          o_mismatch
);

  localparam int ENTRY_W = $clog2(LOSS_RANGES);

  // TRIPLICATED TABLE
  // The leaving limit is taken from the register a cycle late, so that the vote and subtraction
  // of the retire crossing stay off the path into the ranges. A range then leaves a crossing later
  // at most, which only over-covers.
  typedef struct packed {
    loss_range_t [LOSS_RANGES-1:0] range;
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
  // Ages count from the tag of the last cycle, as the new tag arrives late through its vote. Every
  // tag compared here is older than both, so the order of the ages is the same.
  logic [TAG_W-1:0] last_tag_r;
  logic [TAG_W-1:0] limit_age;
  logic [TAG_W-1:0] loss_age;

  always_ff @(posedge i_clk) begin
    last_tag_r <= i_tag;
  end

  assign limit_age = tag_age(last_tag_r, table_r.limit);
  assign loss_age  = tag_age(last_tag_r, i_loss_tag);

  // LEAVING AND CLIPPING
  // Once per crossing a range whose last tag is older than the limit leaves, and a range that
  // stays has its first tag pulled up to the limit. Coverage is judged on the stored range, which
  // gives the same entry decision because a loss older than the limit never enters.
  loss_range_t [LOSS_RANGES-1:0]            kept;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] first_age;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] last_age;
  logic        [LOSS_RANGES-1:0]            covered;

  always_comb begin
    for (int i = 0; i < LOSS_RANGES; i++) begin
      kept[i] = table_r.range[i];
      first_age[i] = tag_age(last_tag_r, table_r.range[i].first);
      last_age[i] = tag_age(last_tag_r, table_r.range[i].last);
      covered[i] = table_r.range[i].valid && (loss_age <= first_age[i])
          && (loss_age >= last_age[i]);

      if (i_phase0 && table_r.range[i].valid && (last_age[i] > limit_age)) begin
        kept[i].valid = 1'b0;
      end else if (i_phase0 && table_r.range[i].valid && (first_age[i] > limit_age)) begin
        kept[i].first = table_r.limit;
      end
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
  // A tag already covered changes nothing. One crossing past the newest range extends it, and
  // with no entry free the newest range widens to take the tag, over-covering the gap.
  logic             entry;
  logic             newest_valid;
  logic [TAG_W-1:0] newest_first_age;
  logic [TAG_W-1:0] newest_last_age;
  logic             extend;
  logic             widen;

  assign entry = i_rst_n && i_loss_valid && (loss_age <= limit_age) && (covered == '0);
  assign newest_valid = kept[table_r.newest].valid;
  assign newest_first_age = first_age[table_r.newest];
  assign newest_last_age = last_age[table_r.newest];
  assign extend = newest_valid && ({1'b0, loss_age} + 1'b1 == {1'b0, newest_last_age});
  assign widen = newest_valid && (free == '0);

  always_comb begin
    table_nxt.range  = kept;
    table_nxt.newest = table_r.newest;
    table_nxt.limit  = i_retire_crossing - TAG_W'(READOUT_DELAY);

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
  end

  assign o_ranges = table_r.range;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < LOSS_RANGES; i++) begin : g_check
    a_first_not_newer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) table_r.range[i].valid |-> (tag_age(
        i_tag, table_r.range[i].first
    ) >= tag_age(
        i_tag, table_r.range[i].last
    )));
  end

  a_loss_entered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry |=> table_r.range[table_r.newest].valid);

  a_loss_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_loss_valid));
`endif

endmodule
