// Claim and loop-length properties of the CAM bank, bound into every bank.
module fv_cam_bank_sva #(
    parameter int ENTRIES = fv_cluster_pkg::CAM_ENTRIES
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_clear,
    input logic                                   i_start,
    input logic                                   i_record_ready,
    input logic                                   o_record_valid,
    input logic                                   o_done,
    input logic [fv_cluster_pkg::CAM_COUNT_W-1:0] count_r,
    input logic [                            2:0] state,
    input logic                                   seed_load,
    input logic                                   gather_load,
    input logic [                    ENTRIES-1:0] first,
    input logic [                    ENTRIES-1:0] match
);

  import fv_cluster_pkg::*;

  localparam int ELAPSED_W = $clog2(2 * ENTRIES + 3);

  // codes of the bank's loop states
  localparam logic [2:0] LOOP_SELECT = 3'd1;
  localparam logic [2:0] LOOP_CLAIM = 3'd2;
  localparam logic [2:0] LOOP_DRAIN = 3'd3;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic looping;

  assign looping = state inside {LOOP_SELECT, LOOP_CLAIM, LOOP_DRAIN};

  // CLAIMS SINCE THE START
  logic [ENTRIES-1:0] occupied;
  logic [ENTRIES-1:0] claim;
  logic [ENTRIES-1:0] claimed_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      occupied[i] = CAM_COUNT_W'(i) < count_r;
      claim[i] = (seed_load && first[i]) || (gather_load && match[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      claimed_r <= '0;
    end else begin
      claimed_r <= claimed_r | claim;
    end
  end

  // LOOP LENGTH
  // Cycles in which a record waits with ready low are not counted.
  logic [ELAPSED_W-1:0] elapsed_r;
  logic [ELAPSED_W-1:0] bound;

  assign bound = ELAPSED_W'(2) * ELAPSED_W'(count_r) + ELAPSED_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      elapsed_r <= '0;
    end else if (looping && !(o_record_valid && !i_record_ready)) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // CLAIM PROPERTIES
  p_claim_once :
  assert property ((claim & (claimed_r | ~occupied)) == '0);

  p_done_claims_occupied :
  assert property (o_done |-> (claimed_r == occupied));

  p_loop_bound :
  assert property (looping |-> (elapsed_r < bound));

endmodule

bind fv_cam_bank fv_cam_bank_sva #(
    .ENTRIES(ENTRIES)
) u_cam_bank_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_clear),
    .i_start       (i_start),
    .i_record_ready(i_record_ready),
    .o_record_valid(o_record_valid),
    .o_done        (o_done),
    .count_r       (count_r),
    .state         (control_r.state),
    .seed_load     (seed_load),
    .gather_load   (gather_load),
    .first         (first),
    .match         (match)
);
