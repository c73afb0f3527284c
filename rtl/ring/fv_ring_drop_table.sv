// Tag ranges of hits dropped on a full ring.
module fv_ring_drop_table
  import fv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic        [      TAG_W-1:0] i_tag,         // current crossing
    input  logic        [      TAG_W-1:0] i_limit,       // leaving limit, retire crossing less D
    input  logic                          i_drop_valid,
    input  logic        [      TAG_W-1:0] i_drop_tag,
    output loss_range_t [LOSS_RANGES-1:0] o_ranges,
    output logic                          o_mismatch
);

  localparam int ENTRY_W = $clog2(LOSS_RANGES);

  // TRIPLICATED TABLE
  // A flipped valid bit would lose a drop flag, so the table is voted like the late-loss table.
  // The leaving limit is applied one cycle late from the same register, which keeps the vote and
  // subtraction of the retire crossing off the path into the ranges. A range then leaves one
  // cycle later, which only over-covers.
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
  // Ages count from the tag of the last cycle, the cycle of the stored limit, as the new tag
  // arrives late through its vote. Drop tags are older than both tags, so their order is kept.
  logic [      TAG_W-1:0]            last_tag_r;
  logic [      TAG_W-1:0]            limit_age;
  logic [      TAG_W-1:0]            drop_age;
  logic [LOSS_RANGES-1:0][TAG_W-1:0] first_age;
  logic [LOSS_RANGES-1:0][TAG_W-1:0] last_age;
  logic                              drop;

  always_ff @(posedge i_clk) begin
    last_tag_r <= i_tag;
  end

  assign limit_age = tag_age(last_tag_r, table_r.limit);
  assign drop_age  = tag_age(last_tag_r, i_drop_tag);
  assign drop      = i_rst_n && i_drop_valid;

  // LEAVING AND CLIPPING
  // A range whose last tag is older than the limit leaves. A range that stays has its first tag
  // pulled up to the limit, so no range grows towards the tag modulus while data is held.
  loss_range_t [LOSS_RANGES-1:0] kept;
  logic [LOSS_RANGES-1:0][TAG_W-1:0] kept_first_age;
  logic [LOSS_RANGES-1:0] free;

  always_comb begin
    for (int i = 0; i < LOSS_RANGES; i++) begin
      first_age[i] = tag_age(last_tag_r, table_r.range[i].first);
      last_age[i] = tag_age(last_tag_r, table_r.range[i].last);
      kept[i] = table_r.range[i];
      kept_first_age[i] = first_age[i];

      if (table_r.range[i].valid && (last_age[i] > limit_age)) begin
        kept[i].valid = 1'b0;
      end else if (table_r.range[i].valid && (first_age[i] > limit_age)) begin
        kept[i].first = table_r.limit;
        kept_first_age[i] = limit_age;
      end

      free[i] = !kept[i].valid;
    end
  end

  // FREE ENTRY
  logic [ENTRY_W-1:0] free_index;

  always_comb begin
    free_index = '0;
    for (int i = LOSS_RANGES - 1; i >= 0; i--) begin
      if (free[i]) begin
        free_index = ENTRY_W'(unsigned'(i));
      end
    end
  end

  // DROP ENTRY
  // A drop joins the newest range when it falls inside it or one crossing past its last tag, and
  // also when no entry is free. Joining takes the older first tag and the newer last tag.
  logic newest_valid;
  logic [TAG_W-1:0] newest_first_age;
  logic [TAG_W-1:0] newest_last_age;
  logic join_inside;
  logic join_newest;

  assign newest_valid = kept[table_r.newest].valid;
  assign newest_first_age = kept_first_age[table_r.newest];
  assign newest_last_age = last_age[table_r.newest];
  assign join_inside = (drop_age <= newest_first_age)
      && ({1'b0, drop_age} + 1'b1 >= {1'b0, newest_last_age});
  assign join_newest = newest_valid && (join_inside || (free == '0));

  always_comb begin
    table_nxt.range  = kept;
    table_nxt.newest = table_r.newest;
    table_nxt.limit  = i_limit;

    if (drop && join_newest) begin
      if (drop_age > newest_first_age) begin
        table_nxt.range[table_r.newest].first = i_drop_tag;
      end
      if (drop_age < newest_last_age) begin
        table_nxt.range[table_r.newest].last = i_drop_tag;
      end
    end else if (drop) begin
      table_nxt.range[free_index].valid = 1'b1;
      table_nxt.range[free_index].first = i_drop_tag;
      table_nxt.range[free_index].last = i_drop_tag;
      table_nxt.newest = free_index;
    end
  end

  assign o_ranges = table_r.range;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar i = 0; i < LOSS_RANGES; i++) begin : g_check
    a_first_not_newer :
    assert property (table_r.range[i].valid |-> (first_age[i] >= last_age[i]));
  end

  a_newest_taken :
  assert property (i_drop_valid |=> table_r.range[table_r.newest].valid);

  a_drop_known :
  assert property (!$isunknown(i_drop_valid));

  a_drop_tag_known :
  assert property (i_drop_valid |-> !$isunknown(i_drop_tag));
`endif

endmodule
