// Reset synchronizer with three independent chains and a voted output.
module fv_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_rst_n,
    output logic [fv_pkg::TMR_COPIES-1:0] o_rst_tmr_n,
    output logic [fv_pkg::TMR_COPIES-1:0] o_release_tmr_n
);

  localparam int COPIES = fv_pkg::TMR_COPIES;

  // STAGE CHECK
  if (STAGES < 2) begin : g_stages_error
    $fatal(1, "fv_reset_sync: STAGES must be at least 2");
  end

  // The chains are shift registers of the pin and have no reset of their own. Keep stops
  // synthesis from joining the three equal chains into one.
  (* keep *)
  logic [COPIES-1:0][STAGES-1:0] chain_r  /* verilator public_flat_rw */;

  // CHAINS
  for (genvar k = 0; k < COPIES; k++) begin : g_chain
    always_ff @(posedge i_clk) begin
      chain_r[k] <= {chain_r[k][STAGES-2:0], i_rst_n};
    end

    assign o_rst_tmr_n[k] = chain_r[k][STAGES-1];
    assign o_release_tmr_n[k] = chain_r[k][STAGES-2];
  end

  // VOTE
  assign o_rst_n = (o_rst_tmr_n[0] & o_rst_tmr_n[1]) | (o_rst_tmr_n[1] & o_rst_tmr_n[2]) |
      (o_rst_tmr_n[0] & o_rst_tmr_n[2]);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The chains hold power-up values until STAGES edges have passed.
  int unsigned edges_seen;
  initial edges_seen = 0;
  always @(posedge i_clk) begin
    if (edges_seen < STAGES) edges_seen <= edges_seen + 1;
  end

  a_voted_reset_delay :
  assert property (@(posedge i_clk) (edges_seen == STAGES) |-> (o_rst_n == $past(i_rst_n, STAGES)));
`endif

endmodule
