// Proof wrapper for the triplicated register with every copy left free at the start.
module formal_tmr_reg #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic                          i_clk,
    input logic [fv_pkg::TMR_COPIES-1:0] i_rst_n,
    input logic [             WIDTH-1:0] i_d
);

  localparam int COPIES = fv_pkg::TMR_COPIES;

  logic [WIDTH-1:0] q;
  logic             mismatch;

  fv_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_d       (i_d),
      .o_q       (q),
      .o_mismatch(mismatch)
  );

  // HELPER REGISTERS
  // The copies have no initial value, so the first cycle starts from every possible upset.
  logic             started_r = 1'b0;
  logic             repair_due_r;
  logic             reset_due_r;
  logic [WIDTH-1:0] written_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    repair_due_r <= mismatch && (i_rst_n == '1);
    reset_due_r  <= (i_rst_n == '0);
    written_r    <= i_d;
  end

  // VOTE
  // Two copies that agree decide the output whatever the third holds.
  logic [COPIES-1:0] outvoted;

  for (genvar k = 0; k < COPIES; k++) begin : g_outvoted
    assign outvoted[k] = u_dut.copy_r[(k+1)%COPIES] == u_dut.copy_r[(k+2)%COPIES];
  end

  always_comb begin
    for (int k = 0; k < COPIES; k++) begin
      if (outvoted[k]) begin
        assert (q == u_dut.copy_r[(k+1)%COPIES]);
      end
    end
  end

  // REPAIR
  always_comb begin
    if (started_r && repair_due_r) begin
      assert (!mismatch);
      assert (q == written_r);
    end
    if (started_r && reset_due_r) begin
      assert (!mismatch);
      assert (q == RESET_VALUE);
    end
  end

endmodule
