// Engine read pointers for proofs: each steps freely, one entry at a time, up to the write pointer.
module formal_engine_pointers
  import fv_pkg::*;
  import fv_matcher_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_started,
    input  logic [ENGINE_READERS-1:0]                    i_step,
    input  logic [ TRIGGER_PTR_W-1:0]                    i_write_pointer,
    output logic [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] o_pointer
);

  localparam logic [TRIGGER_PTR_W-1:0] DEPTH = TRIGGER_PTR_W'(TRIGGER_DEPTH);

  logic [ENGINE_READERS-1:0][TRIGGER_PTR_W-1:0] pointer_r;

  // POINTERS
  for (genvar i = 0; i < ENGINE_READERS; i++) begin : g_engine
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pointer_r[i] <= '0;
      end else if (i_step[i] && (pointer_r[i] != i_write_pointer)) begin
        pointer_r[i] <= pointer_r[i] + TRIGGER_PTR_W'(1);
      end
    end

    // The FIFO must never lap a waiting engine.
    always_comb begin
      if (i_started && i_rst_n) begin
        assert (TRIGGER_PTR_W'(i_write_pointer - pointer_r[i]) <= DEPTH);
      end
    end
  end

  assign o_pointer = pointer_r;

endmodule
