// Table SRAM for proofs: every read returns a free value.
module fv_sram_sp #(
    parameter  int DEPTH  = 8,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_address,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] data;

  assign o_rdata = data;

endmodule
