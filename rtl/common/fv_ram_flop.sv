// Flop array with several write ports and combinational reads.
module fv_ram_flop #(
    parameter  int DEPTH       = 32,
    parameter  int WIDTH       = 55,
    parameter  int READ_PORTS  = 1,
    parameter  int WRITE_PORTS = 1,
    localparam int ADDR_W      = $clog2(DEPTH)
) (
    input  logic                               i_clk,
    input  logic [WRITE_PORTS-1:0]             i_write,
    input  logic [WRITE_PORTS-1:0][ADDR_W-1:0] i_write_address,
    input  logic [WRITE_PORTS-1:0][ WIDTH-1:0] i_wdata,
    input  logic [ READ_PORTS-1:0][ADDR_W-1:0] i_read_address,
    output logic [ READ_PORTS-1:0][ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] memory[DEPTH]  /* verilator public_flat_rw */;

  // WRITE
  // Ports are applied in order, so the highest port wins on a shared address.
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (i_write[port]) begin
        memory[i_write_address[port]] <= i_wdata[port];
      end
    end
  end

  // READ
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    assign o_rdata[port] = memory[i_read_address[port]];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar port = 0; port < WRITE_PORTS; port++) begin : g_write_check
    a_write_address_in_range :
    assert property (@(posedge i_clk) i_write[port] |-> (int'(i_write_address[port]) < DEPTH));

    a_write_known :
    assert property (@(posedge i_clk) !$isunknown(i_write[port]));
  end
`endif

endmodule
