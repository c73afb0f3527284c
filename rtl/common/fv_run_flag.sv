// Out-of-reset flag of one unit, equal to the voted internal reset with a fan-out of its own.
module fv_run_flag (
    input  logic                          i_clk,
    input  logic [fv_pkg::TMR_COPIES-1:0] i_release_tmr_n,
    output logic                          o_run
);

  localparam int COPIES = fv_pkg::TMR_COPIES;

  // The copies take the reset chains one stage before their end, so the flag rises in the cycle in
  // which the internal reset ends. They are the chains' last stage for this unit and have no reset.
  (* keep *)
  logic [COPIES-1:0] run_r  /* verilator public_flat_rw */;

  // COPIES
  always_ff @(posedge i_clk) begin
    run_r <= i_release_tmr_n;
  end

  // VOTE
  assign o_run = (run_r[0] & run_r[1]) | (run_r[1] & run_r[2]) | (run_r[0] & run_r[2]);

endmodule
