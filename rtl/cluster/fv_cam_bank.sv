// CAM bank: the sorted hits of one event and the seed loop that clusters them.
module fv_cam_bank #(
    parameter int ENTRIES = fv_cluster_pkg::CAM_ENTRIES
) (
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    input  logic                    [                  fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                                               i_clear,
    input  logic                                                               i_insert,
    input  fv_cluster_pkg::corrected_hit_t                                               i_hit,
    output logic                    [         fv_cluster_pkg::CAM_COUNT_W-1:0] o_count,
    input  logic                                                               i_start,
    input  logic                    [          fv_cluster_pkg::TIME_CUT_W-1:0] i_time_cut,
    output logic                                                               o_record_valid,
    output fv_cluster_pkg::record_t                                            o_record,
    output logic                    [$clog2(fv_cluster_pkg::MASK_W + 2) - 1:0] o_record_parity,
    input  logic                                                               i_record_ready,
    output logic                                                               o_done,
    output logic                                                               o_claim_error,
    output logic                                                               o_mismatch
);

  import fv_pkg::*;
  import fv_cluster_pkg::*;

  localparam int KEY_W = TOT_W + COLUMN_W + ROW_W + OFFSET_W;
  localparam int LIMIT_W = TIME_W + 2;  // seed time plus or minus the cut
  localparam int SUM_W = TOT_W + $clog2(MASK_W + 1);  // seed and eight neighbours
  localparam int PARITY_COUNT_W = $clog2(MASK_W + 2);
  localparam int STEP_W = $clog2(MASK_W + 2);  // seeds and mask bits of one record
  localparam logic [TOT_SUM_W-1:0] TOT_SUM_MAX = '1;

  typedef enum logic [2:0] {
    LOOP_IDLE   = 3'd0,
    LOOP_SELECT = 3'd1,  // find the first unclaimed entry and register it as the seed
    LOOP_CLAIM  = 3'd2,  // compare every entry with the seed and claim the matches
    LOOP_DRAIN  = 3'd3,  // every entry claimed, records still in the pipeline
    LOOP_DONE   = 3'd4
  } loop_state_e;

  typedef struct packed {
    loop_state_e            state;
    logic                   gather_valid;
    logic                   record_valid;
    logic [CAM_COUNT_W-1:0] tally;         // seeds and mask bits of the records formed
  } control_t;

  localparam control_t CONTROL_RESET = '{
      state: LOOP_IDLE,
      gather_valid: 1'b0,
      record_valid: 1'b0,
      tally: '0
  };

  // Claimed neighbours of one seed, gathered by mask position
  typedef struct packed {
    logic [COLUMN_W-1:0]          column;
    logic [ROW_W-1:0]             row;
    logic [OFFSET_W-1:0]          offset;
    logic signed [TIME_W-1:0]     time_ps;
    logic [TOT_W-1:0]             seed_tot;
    logic                         seed_bad;     // seed flagged or failed parity
    logic                         seed_parity;  // seed failed parity
    logic [MASK_W-1:0]            present;
    logic [MASK_W-1:0][TOT_W-1:0] tot;
    logic [MASK_W-1:0]            bad;
    logic [MASK_W-1:0]            parity;
  } gather_t;

  // ENTRIES
  cam_entry_t                      cam_entry_r      [ENTRIES]  /* verilator public_flat_rw */;

  // TRIPLICATED STATE
  control_t                        control_r;
  control_t                        control_nxt;
  logic       [   CAM_COUNT_W-1:0] count_r;
  logic       [   CAM_COUNT_W-1:0] count_nxt;
  logic       [       ENTRIES-1:0] claimed_r;
  logic       [       ENTRIES-1:0] claimed_nxt;
  logic                            control_mismatch;
  logic                            count_mismatch;
  logic                            claimed_mismatch;

  // DATA REGISTERS
  logic       [    TIME_CUT_W-1:0] time_cut_r;
  cam_entry_t                      seed_r;
  gather_t                         gather_r;
  record_t                         record_r;
  logic       [PARITY_COUNT_W-1:0] record_parity_r;

  // Sort key, ascending: descending TOT, then pixel address, then crossing offset
  function automatic logic [KEY_W-1:0] sort_key(
      input logic [TOT_W-1:0] tot, input logic [COLUMN_W-1:0] column, input logic [ROW_W-1:0] row,
      input logic [OFFSET_W-1:0] offset);
    return {~tot, column, row, offset};
  endfunction

  // INSERTION
  // A clear in the same cycle empties the bank first, so the new hit lands in entry 0.
  logic       [CAM_COUNT_W-1:0] insert_base;
  logic                         insert_take;
  logic       [      KEY_W-1:0] hit_key;
  cam_entry_t                   hit_entry;
  logic       [    ENTRIES-1:0] occupied;
  logic       [    ENTRIES-1:0] behind;  // occupied and sorted after the new hit
  logic       [    ENTRIES-1:0] entry_load;

  assign insert_base = i_clear ? '0 : count_r;
  assign insert_take = i_insert && (insert_base != CAM_COUNT_W'(ENTRIES));
  assign hit_key = sort_key(i_hit.tot, i_hit.column, i_hit.row, i_hit.offset);

  always_comb begin
    hit_entry.column = i_hit.column;
    hit_entry.row = i_hit.row;
    hit_entry.offset = i_hit.offset;
    hit_entry.time_ps = i_hit.time_ps;
    hit_entry.tot = i_hit.tot;
    hit_entry.flags = i_hit.flags;
    hit_entry.parity = ^i_hit;
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      occupied[i] = CAM_COUNT_W'(i) < count_r;
      behind[i] = occupied[i] && !i_clear &&
          (sort_key(cam_entry_r[i].tot, cam_entry_r[i].column, cam_entry_r[i].row,
                    cam_entry_r[i].offset) > hit_key);
    end
  end

  cam_entry_t entry_nxt[ENTRIES];

  // Entries behind the insertion point move up by one, and the first of them, or the entry at
  // the count, takes the new hit.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (i == 0) begin
        entry_nxt[i]  = hit_entry;
        entry_load[i] = insert_take && (behind[i] || (insert_base == '0));
      end else begin
        entry_nxt[i] = behind[i-1] ? cam_entry_r[i-1] : hit_entry;
        entry_load[i] = insert_take && (behind[i-1] || behind[i]
                                        || (insert_base == CAM_COUNT_W'(i)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (entry_load[i]) begin
        cam_entry_r[i] <= entry_nxt[i];
      end
    end
  end

  // LOAD COUNT
  always_comb begin
    count_nxt = count_r;
    if (insert_take) begin
      count_nxt = insert_base + 1'b1;
    end else if (i_clear) begin
      count_nxt = '0;
    end
  end

  fv_tmr_reg #(
      .WIDTH(CAM_COUNT_W)
  ) u_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (count_nxt),
      .o_q       (count_r),
      .o_mismatch(count_mismatch)
  );

  // SEED SELECT
  // Reset, clear and start mark the entries past the count as claimed, so the select does not
  // wait for the count compare. The lowest unclaimed entry is found and muxed per group of eight,
  // in parallel with the search for the lowest open group.
  localparam int GROUP_W = 8;
  localparam int GROUPS = ENTRIES / GROUP_W;

  logic       [    ENTRIES-1:0]              unclaimed;
  logic       [     GROUPS-1:0][GROUP_W-1:0] group_unclaimed;
  logic       [     GROUPS-1:0][GROUP_W-1:0] group_lowest;
  logic       [     GROUPS-1:0]              group_open;
  logic       [     GROUPS-1:0]              group_first;
  cam_entry_t                                group_seed      [GROUPS];
  logic       [    ENTRIES-1:0]              first;
  logic                                      any_unclaimed;
  cam_entry_t                                seed;

  assign unclaimed = ~claimed_r;
  assign group_unclaimed = unclaimed;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_lowest[g] = group_unclaimed[g] & (~group_unclaimed[g] + 1'b1);
      group_open[g]   = |group_unclaimed[g];
      group_seed[g]   = '0;
      for (int j = 0; j < GROUP_W; j++) begin
        group_seed[g] = group_seed[g] |
            ({$bits(cam_entry_t) {group_lowest[g][j]}} & cam_entry_r[g*GROUP_W+j]);
      end
    end
  end

  assign group_first   = group_open & (~group_open + 1'b1);
  assign any_unclaimed = |group_open;

  always_comb begin
    seed = '0;
    for (int g = 0; g < GROUPS; g++) begin
      seed = seed | ({$bits(cam_entry_t) {group_first[g]}} & group_seed[g]);
      for (int j = 0; j < GROUP_W; j++) begin
        first[g*GROUP_W+j] = group_first[g] & group_lowest[g][j];
      end
    end
  end

  // TIME WINDOW
  // The window is formed from the registered seed in the claim cycle, which has more slack than
  // the seed mux.
  logic signed [LIMIT_W-1:0] seed_time;
  logic signed [LIMIT_W-1:0] cut;
  logic signed [LIMIT_W-1:0] low;
  logic signed [LIMIT_W-1:0] high;

  assign seed_time = LIMIT_W'($signed(seed_r.time_ps));
  assign cut = $signed({2'b00, time_cut_r});
  assign low = seed_time - cut;
  assign high = seed_time + cut;

  // PARALLEL COMPARE
  // The pixel's own position has no mask bit, so a second hit of the seed's pixel and offset is
  // left unclaimed and seeds a record of its own.
  logic [ENTRIES-1:0]             match;
  logic [ENTRIES-1:0][MASK_W-1:0] position;
  logic [ENTRIES-1:0]             parity_fail;
  logic [ENTRIES-1:0]             entry_bad;
  logic                               seed_parity_fail;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [COLUMN_W:0] column_step;
      logic [ROW_W:0] row_step;
      logic column_before;
      logic column_same;
      logic column_after;
      logic row_before;
      logic row_same;
      logic row_after;
      logic signed [LIMIT_W-1:0] entry_time;
      logic in_time;

      column_step = {1'b0, cam_entry_r[i].column} - {1'b0, seed_r.column};
      row_step = {1'b0, cam_entry_r[i].row} - {1'b0, seed_r.row};
      column_before = (column_step == '1);
      column_same = (column_step == '0);
      column_after = (column_step == (COLUMN_W + 1)'(1));
      row_before = (row_step == '1);
      row_same = (row_step == '0);
      row_after = (row_step == (ROW_W + 1)'(1));

      // bit order of the record's mask table
      position[i][0] = column_before && row_before;
      position[i][1] = column_before && row_same;
      position[i][2] = column_before && row_after;
      position[i][3] = column_same && row_before;
      position[i][4] = column_same && row_after;
      position[i][5] = column_after && row_before;
      position[i][6] = column_after && row_same;
      position[i][7] = column_after && row_after;

      entry_time = LIMIT_W'($signed(cam_entry_r[i].time_ps));
      in_time = (entry_time >= low) && (entry_time <= high);

      match[i] = unclaimed[i] && (cam_entry_r[i].offset == seed_r.offset) && in_time
          && (|position[i]);
      parity_fail[i] = ^cam_entry_r[i];
      entry_bad[i] = cam_entry_r[i].flags.cal_fallback || cam_entry_r[i].flags.coef_error
          || parity_fail[i];
    end
  end

  assign seed_parity_fail = ^seed_r;

  // GATHER BY POSITION
  // One AND-OR select per mask position replaces a sum over every entry. Two claimed hits at
  // one position need a repeated pixel and offset. Their TOT values are then ORed, and the claim
  // check flags the event.
  gather_t gather;

  always_comb begin
    gather.column      = seed_r.column;
    gather.row         = seed_r.row;
    gather.offset      = seed_r.offset;
    gather.time_ps     = seed_r.time_ps;
    gather.seed_tot    = seed_r.tot;
    gather.seed_parity = seed_parity_fail;
    gather.seed_bad    = seed_r.flags.cal_fallback || seed_r.flags.coef_error || seed_parity_fail;
    gather.present     = '0;
    gather.tot         = '0;
    gather.bad         = '0;
    gather.parity      = '0;
    for (int k = 0; k < MASK_W; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic member;
        member = match[i] && position[i][k];
        gather.present[k] = gather.present[k] | member;
        gather.tot[k] = gather.tot[k] | ({TOT_W{member}} & cam_entry_r[i].tot);
        gather.bad[k] = gather.bad[k] | (member & entry_bad[i]);
        gather.parity[k] = gather.parity[k] | (member & parity_fail[i]);
      end
    end
  end

  // RECORD FORMATION
  logic    [           TOT_W:0] pair_sum     [MASK_W/2];
  logic    [         TOT_W+1:0] quad_sum     [MASK_W/4];
  logic    [         TOT_W+2:0] ring_sum;
  logic    [         SUM_W-1:0] tot_total;
  logic    [PARITY_COUNT_W-1:0] parity_count;
  logic    [        STEP_W-1:0] tally_step;
  record_t                      record;

  // balanced adder tree over the eight positions, then the seed
  always_comb begin
    for (int k = 0; k < MASK_W / 2; k++) begin
      pair_sum[k] = (TOT_W + 1)'(gather_r.tot[2*k]) + (TOT_W + 1)'(gather_r.tot[2*k+1]);
    end
    for (int k = 0; k < MASK_W / 4; k++) begin
      quad_sum[k] = (TOT_W + 2)'(pair_sum[2*k]) + (TOT_W + 2)'(pair_sum[2*k+1]);
    end
    ring_sum  = (TOT_W + 3)'(quad_sum[0]) + (TOT_W + 3)'(quad_sum[1]);
    tot_total = SUM_W'(ring_sum) + SUM_W'(gather_r.seed_tot);
  end

  always_comb begin
    parity_count = PARITY_COUNT_W'(gather_r.seed_parity);
    tally_step   = STEP_W'(1);
    for (int k = 0; k < MASK_W; k++) begin
      parity_count = parity_count + PARITY_COUNT_W'(gather_r.parity[k]);
      tally_step   = tally_step + STEP_W'(gather_r.present[k]);
    end
  end

  always_comb begin
    record.marker  = 1'b1;
    record.column  = gather_r.column;
    record.row     = gather_r.row;
    record.offset  = gather_r.offset;
    record.mask    = gather_r.present;
    record.time_ps = gather_r.time_ps;
    record.tot_sum = (tot_total > SUM_W'(TOT_SUM_MAX)) ? TOT_SUM_MAX : TOT_SUM_W'(tot_total);
    record.quality = gather_r.seed_bad || (|gather_r.bad);
  end

  // LOOP CONTROL
  logic record_take;
  logic record_load;
  logic gather_free;
  logic seed_load;
  logic gather_load;

  assign record_take = control_r.record_valid && i_record_ready;
  assign record_load = control_r.gather_valid && (!control_r.record_valid || i_record_ready);
  assign gather_free = !control_r.gather_valid || record_load;

  always_comb begin
    control_nxt = control_r;
    claimed_nxt = claimed_r;
    seed_load   = 1'b0;
    gather_load = 1'b0;

    // record pipeline
    if (record_take) begin
      control_nxt.record_valid = 1'b0;
    end
    if (record_load) begin
      control_nxt.gather_valid = 1'b0;
      control_nxt.record_valid = 1'b1;
      control_nxt.tally        = control_r.tally + CAM_COUNT_W'(tally_step);
    end

    case (control_r.state)
      LOOP_IDLE: begin
      end

      LOOP_SELECT: begin
        if (any_unclaimed) begin
          claimed_nxt       = claimed_r | first;
          seed_load         = 1'b1;
          control_nxt.state = LOOP_CLAIM;
        end else begin
          control_nxt.state = LOOP_DRAIN;
        end
      end

      LOOP_CLAIM: begin
        if (gather_free) begin
          claimed_nxt              = claimed_r | match;
          gather_load              = 1'b1;
          control_nxt.gather_valid = 1'b1;
          control_nxt.state        = LOOP_SELECT;
        end
      end

      LOOP_DRAIN: begin
        if (!control_r.gather_valid && (!control_r.record_valid || record_take)) begin
          control_nxt.state = LOOP_DONE;
        end
      end

      LOOP_DONE: begin
        // a later insert makes the result stale
        if (i_insert) begin
          control_nxt.state = LOOP_IDLE;
        end
      end

      default: begin
        control_nxt.state = LOOP_IDLE;
      end
    endcase

    if (i_start || i_clear) begin
      claimed_nxt              = i_clear ? '1 : ~occupied;
      control_nxt.tally        = '0;
      control_nxt.gather_valid = 1'b0;
      control_nxt.record_valid = 1'b0;
      control_nxt.state        = i_clear ? LOOP_IDLE : LOOP_SELECT;
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (control_nxt),
      .o_q       (control_r),
      .o_mismatch(control_mismatch)
  );

  fv_tmr_reg #(
      .WIDTH      (ENTRIES),
      .RESET_VALUE('1)
  ) u_claimed (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (claimed_nxt),
      .o_q       (claimed_r),
      .o_mismatch(claimed_mismatch)
  );

  // DATA PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_cut_r      <= '0;
      seed_r          <= '0;
      gather_r        <= '0;
      record_r        <= '0;
      record_parity_r <= '0;
    end else begin
      if (i_start) begin
        time_cut_r <= i_time_cut;
      end
      if (seed_load) begin
        seed_r <= seed;
      end
      if (gather_load) begin
        gather_r <= gather;
      end
      if (record_load) begin
        record_r        <= record;
        record_parity_r <= parity_count;
      end
    end
  end

  // OUTPUTS
  assign o_count = count_r;
  assign o_record_valid = control_r.record_valid;
  assign o_record = record_r;
  assign o_record_parity = record_parity_r;
  assign o_done = (control_r.state == LOOP_DONE);
  assign o_claim_error = o_done && (control_r.tally != count_r);
  assign o_mismatch = control_mismatch || count_mismatch || claimed_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic looping;
  logic state_legal;

  assign looping = control_r.state inside {LOOP_SELECT, LOOP_CLAIM, LOOP_DRAIN};
  assign state_legal = control_r.state inside {LOOP_IDLE, LOOP_SELECT, LOOP_CLAIM, LOOP_DRAIN,
                                               LOOP_DONE};

  a_insert_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_insert && !i_clear) |-> (count_r != CAM_COUNT_W'(ENTRIES)));

  a_insert_not_looping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_insert && !i_clear) |-> !looping);

  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (!i_insert && !i_clear && !looping));

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CAM_COUNT_W'(ENTRIES));

  a_unclaimed_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (unclaimed & ~occupied) == '0);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_record_valid && !i_record_ready && !i_clear) |=> (o_record_valid && $stable(
      o_record
  ) && $stable(
      o_record_parity
  )));

  a_pipeline_in_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.gather_valid || control_r.record_valid) |-> looping);

  a_seed_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first));

  a_tally_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) control_r.tally <= count_r);

  a_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_record_valid);

  a_done_claims_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (unclaimed == '0));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_legal);
`endif

endmodule
