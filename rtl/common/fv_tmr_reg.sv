// Triplicated register with majority vote and a mismatch flag.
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

  localparam int COPIES = fv_pkg::TMR_COPIES;

  // Synthesis joins registers with equal inputs, so the copies carry keep.
  (* keep *)
  logic [COPIES-1:0][WIDTH-1:0] copy_r  /* verilator public_flat_rw */;

  // COPIES
  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[k]) begin
        copy_r[k] <= RESET_VALUE;
      end else begin
        copy_r[k] <= i_d;
      end
    end
  end

  // VOTE
  assign o_q = (copy_r[0] & copy_r[1]) | (copy_r[1] & copy_r[2]) | (copy_r[0] & copy_r[2]);
  assign o_mismatch = (copy_r[0] != copy_r[1]) || (copy_r[1] != copy_r[2]);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every copy is rewritten on each edge, so with all resets alike a disagreement lasts one cycle.
  // Upsets into the same register in two consecutive cycles trip this check.
  logic resets_alike;
  assign resets_alike = (i_rst_n == '1) || (i_rst_n == '0);

  a_repaired_next_cycle :
  assert property (@(posedge i_clk) (o_mismatch && resets_alike) |=> !o_mismatch);
`endif

endmodule
