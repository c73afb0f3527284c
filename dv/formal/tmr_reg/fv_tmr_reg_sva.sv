// Vote and repair properties of the triplicated register, bound into every instance.
module fv_tmr_reg_sva #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic                                     i_clk,
    input logic [fv_pkg::TMR_COPIES-1:0]            i_rst_n,
    input logic [             WIDTH-1:0]            i_d,
    input logic [             WIDTH-1:0]            o_q,
    input logic                                     o_mismatch,
    input logic [fv_pkg::TMR_COPIES-1:0][WIDTH-1:0] copy_r
);

  localparam int COPIES = fv_pkg::TMR_COPIES;

  default clocking @(posedge i_clk);
  endclocking

  // VOTE
  for (genvar k = 0; k < COPIES; k++) begin : g_vote
    p_outvoted :
    assert property ((copy_r[(k+1)%COPIES] == copy_r[(k+2)%COPIES]) |->
                     (o_q == copy_r[(k+1)%COPIES]));
  end

  // REPAIR
  p_repaired :
  assert property ((o_mismatch && (i_rst_n == '1)) |=> !o_mismatch);

  p_written :
  assert property ((i_rst_n == '1) |=> (o_q == $past(i_d)));

  p_reset :
  assert property ((i_rst_n == '0) |=> (!o_mismatch && (o_q == RESET_VALUE)));

endmodule

bind fv_tmr_reg fv_tmr_reg_sva #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tmr_reg_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_d       (i_d),
    .o_q       (o_q),
    .o_mismatch(o_mismatch),
    .copy_r    (copy_r)
);
