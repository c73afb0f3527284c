// Grant bound of the bank allocator, bound into every allocator.
module fv_bank_allocator_sva #(
    parameter int ENTRIES = fv_cluster_pkg::CAM_ENTRIES
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_claim,
    input logic [fv_cluster_pkg::CAM_COUNT_W-1:0] i_claim_hits,
    input logic                                   o_grant,
    input logic                                   o_read_valid,
    input logic                                   i_read_taken
);

  import fv_cluster_pkg::*;

  localparam int WAIT_W = $clog2(ENTRIES + STORE_READ_LATENCY + 3);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // CLAIM WAIT
  // Cycles in which a load's read waits for the port are not counted.
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] grant_bound;

  assign grant_bound = WAIT_W'(i_claim_hits) + WAIT_W'(STORE_READ_LATENCY + 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_claim || o_grant) begin
      wait_r <= '0;
    end else if (!(o_read_valid && !i_read_taken) && (wait_r != '1)) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // GRANT PROPERTY
  p_grant_bound :
  assert property (i_claim |-> (wait_r < grant_bound));

endmodule

bind fv_bank_allocator fv_bank_allocator_sva #(
    .ENTRIES(ENTRIES)
) u_bank_allocator_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_claim     (i_claim),
    .i_claim_hits(i_claim_hits),
    .o_grant     (o_grant),
    .o_read_valid(o_read_valid),
    .i_read_taken(i_read_taken)
);
