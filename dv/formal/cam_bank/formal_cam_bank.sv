// Proof wrapper for one CAM bank of eight entries under the allocator's command rules.
module formal_cam_bank
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_clear,
    input logic                                    i_insert,
    input corrected_hit_t                          i_hit,
    input logic                                    i_start,
    input logic           [        TIME_CUT_W-1:0] i_time_cut,
    input logic                                    i_record_ready
);

  localparam int ENTRIES = 8;
  localparam int PARITY_COUNT_W = $clog2(MASK_W + 2);
  localparam int ELAPSED_W = 8;

  logic                          record_valid;
  record_t                       record;
  logic     [PARITY_COUNT_W-1:0] record_parity;
  logic     [   CAM_COUNT_W-1:0] count;
  logic                          done;
  logic                          claim_error;
  logic                          mismatch;

  fv_cam_bank #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rst_tmr_n    ({TMR_COPIES{i_rst_n}}),
      .i_clear        (i_clear),
      .i_insert       (i_insert),
      .i_hit          (i_hit),
      .o_count        (count),
      .i_start        (i_start),
      .i_time_cut     (i_time_cut),
      .o_record_valid (record_valid),
      .o_record       (record),
      .o_record_parity(record_parity),
      .i_record_ready (i_record_ready),
      .o_done         (done),
      .o_claim_error  (claim_error),
      .o_mismatch     (mismatch)
  );

  // LOOP STATE
  // Codes of the bank's loop states, which the proof cannot name across the hierarchy
  localparam logic [2:0] LOOP_SELECT = 3'd1;
  localparam logic [2:0] LOOP_CLAIM = 3'd2;
  localparam logic [2:0] LOOP_DRAIN = 3'd3;

  logic looping;
  logic claiming;
  logic draining;

  assign claiming = (u_dut.control_r.state == LOOP_CLAIM);
  assign draining = (u_dut.control_r.state == LOOP_DRAIN);
  assign looping  = (u_dut.control_r.state == LOOP_SELECT) || claiming || draining;

  // ENVIRONMENT
  // The allocator's rules: inserts only below the full count and outside the loop, and a start
  // alone, outside the loop. A clear may come at any time. Record ready and the hits are free.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_insert && !i_clear) begin
      assume (count != CAM_COUNT_W'(ENTRIES));
      assume (!looping);
    end
    if (i_start) begin
      assume (!i_insert && !i_clear && !looping);
    end
  end

  // CLAIMS SINCE THE START
  logic [    ENTRIES-1:0] occupied;
  logic [    ENTRIES-1:0] claim;
  logic [    ENTRIES-1:0] claimed_r;
  logic [CAM_COUNT_W-1:0] claimed_count;
  logic [CAM_COUNT_W-1:0] seeds_r;

  always_comb begin
    claimed_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      occupied[i] = CAM_COUNT_W'(i) < count;
      claim[i] = (u_dut.seed_load && u_dut.first[i]) || (u_dut.gather_load && u_dut.match[i]);
      claimed_count = claimed_count + CAM_COUNT_W'(claimed_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      claimed_r <= '0;
      seeds_r   <= '0;
    end else begin
      claimed_r <= claimed_r | claim;
      seeds_r   <= seeds_r + CAM_COUNT_W'(u_dut.seed_load);
    end
  end

  // LOOP LENGTH
  // Cycles in which a record waits with ready low are not counted.
  logic                 stall;
  logic [ELAPSED_W-1:0] elapsed_r;
  logic [ELAPSED_W-1:0] bound;

  assign stall = record_valid && !i_record_ready;
  assign bound = ELAPSED_W'(2) * ELAPSED_W'(count) + ELAPSED_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      elapsed_r <= '0;
    end else if (looping && !stall) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // HELPER INVARIANTS
  // Every two counted cycles of the loop give a seed, and every seed claims at least its own
  // entry. A drain with a gathered record left has used one cycle less.
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (count <= CAM_COUNT_W'(ENTRIES));
    end
    if (started_r && i_rst_n && looping) begin
      assert (u_dut.claimed_r == (claimed_r | ~occupied));
      assert ((claimed_r & ~occupied) == '0);
      assert (!draining || (claimed_r == occupied));
      assert (seeds_r <= claimed_count);
      assert (elapsed_r + ELAPSED_W'(claiming) <= ELAPSED_W'(2) * ELAPSED_W'(seeds_r)
              + ELAPSED_W'(draining && !u_dut.control_r.gather_valid));
    end
  end

  // CLAIM PROPERTIES
  always_comb begin
    if (started_r && i_rst_n) begin
      assert ((claim & (claimed_r | ~occupied)) == '0);
      assert (!done || (claimed_r == occupied));
      assert (!looping || (elapsed_r < bound));
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (done && (count == CAM_COUNT_W'(ENTRIES)) && (elapsed_r == bound));
      cover (done && (count == CAM_COUNT_W'(ENTRIES)) && (seeds_r == CAM_COUNT_W'(1)));
    end
  end

endmodule
