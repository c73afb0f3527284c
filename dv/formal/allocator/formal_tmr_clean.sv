// Triplicated register for proofs without upsets: one copy, never a mismatch. The tmr_reg proof
// shows that the real register holds the written value so whenever its resets agree.
module fv_tmr_reg #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                          i_clk,
    input  logic [fv_pkg::TMR_COPIES-1:0] i_rst_n,
    input  logic [             WIDTH-1:0] i_d,
    output logic [             WIDTH-1:0] o_q,
    output logic                          o_mismatch
);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n[0]) begin
      o_q <= RESET_VALUE;
    end else begin
      o_q <= i_d;
    end
  end

  assign o_mismatch = 1'b0;

endmodule
