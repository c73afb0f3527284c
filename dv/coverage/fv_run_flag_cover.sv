// Run flag copies out of step with the vote.
module fv_run_flag_cover
  import fv_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_run,
    input logic [TMR_COPIES-1:0] i_copies
);

  // The flag has no reset and starts from random values, so the point is armed by an initial
  // value and waits for every copy to have been low once.
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_copies == '0) begin
      armed_r <= 1'b1;
    end
  end

  copy_disagrees :
  cover property (@(posedge i_clk) armed_r && i_run && (i_copies != '1));

endmodule
