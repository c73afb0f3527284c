// Tag ranges of hits dropped on a full ring.
module fv_ring_drop_table
  import fv_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [      TAG_W-1:0] i_tag,         // current crossing
    input  logic        [      TAG_W-1:0] i_limit,       // leaving limit, retire crossing less D
    input  logic                          i_drop_valid,
    input  logic        [      TAG_W-1:0] i_drop_tag,
    output loss_range_t [LOSS_RANGES-1:0] o_ranges
);

  localparam int ENTRY_W = $clog2(LOSS_RANGES);

  loss_range_t [LOSS_RANGES-1:0]            entry_r;
  loss_range_t [LOSS_RANGES-1:0]            entry_nxt;
  logic        [    ENTRY_W-1:0]            newest_r;
  logic        [    ENTRY_W-1:0]            newest_nxt;

  // AGES
  logic        [      TAG_W-1:0]            limit_age;
  logic        [      TAG_W-1:0]            drop_age;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] first_age;
  logic        [LOSS_RANGES-1:0][TAG_W-1:0] last_age;

  assign limit_age = tag_age(i_tag, i_limit);
  assign drop_age  = tag_age(i_tag, i_drop_tag);

  // LEAVING AND CLIPPING
  // A range whose last tag is older than the limit leaves. A range that stays has its first tag
  // pulled up to the limit, so no range grows towards the tag modulus while data is held.
  loss_range_t [LOSS_RANGES-1:0] kept;
  logic [LOSS_RANGES-1:0][TAG_W-1:0] kept_first_age;
  logic [LOSS_RANGES-1:0] free;

  always_comb begin
    for (int i = 0; i < LOSS_RANGES; i++) begin
      first_age[i] = tag_age(i_tag, entry_r[i].first);
      last_age[i] = tag_age(i_tag, entry_r[i].last);
      kept[i] = entry_r[i];
      kept_first_age[i] = first_age[i];

      if (entry_r[i].valid && (last_age[i] > limit_age)) begin
        kept[i].valid = 1'b0;
      end else if (entry_r[i].valid && (first_age[i] > limit_age)) begin
        kept[i].first = i_limit;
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

  assign newest_valid = kept[newest_r].valid;
  assign newest_first_age = kept_first_age[newest_r];
  assign newest_last_age = last_age[newest_r];
  assign join_inside = (drop_age <= newest_first_age)
      && ({1'b0, drop_age} + 1'b1 >= {1'b0, newest_last_age});
  assign join_newest = newest_valid && (join_inside || (free == '0));

  always_comb begin
    entry_nxt  = kept;
    newest_nxt = newest_r;

    if (i_drop_valid && join_newest) begin
      if (drop_age > newest_first_age) begin
        entry_nxt[newest_r].first = i_drop_tag;
      end
      if (drop_age < newest_last_age) begin
        entry_nxt[newest_r].last = i_drop_tag;
      end
    end else if (i_drop_valid) begin
      entry_nxt[free_index].valid = 1'b1;
      entry_nxt[free_index].first = i_drop_tag;
      entry_nxt[free_index].last = i_drop_tag;
      newest_nxt = free_index;
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r  <= '0;
      newest_r <= '0;
    end else begin
      entry_r  <= entry_nxt;
      newest_r <= newest_nxt;
    end
  end

  assign o_ranges = entry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar i = 0; i < LOSS_RANGES; i++) begin : g_check
    a_first_not_newer :
    assert property (entry_r[i].valid |-> (first_age[i] >= last_age[i]));
  end

  a_newest_taken :
  assert property (i_drop_valid |=> entry_r[newest_r].valid);

  a_drop_known :
  assert property (!$isunknown(i_drop_valid));

  a_drop_tag_known :
  assert property (i_drop_valid |-> !$isunknown(i_drop_tag));
`endif

endmodule
