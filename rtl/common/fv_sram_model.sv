// Behavioural model of a single-port SRAM macro with one-cycle read access.
module fv_sram_model #(
    parameter  int DEPTH  = 512,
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

  logic [WIDTH-1:0] memory  [DEPTH]  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] rdata_r;

  // ACCESS
  always_ff @(posedge i_clk) begin
    if (i_enable && i_write) begin
      memory[i_address] <= i_wdata;
    end
  end

  // The macro keeps its output until the next read, writes included.
  always_ff @(posedge i_clk) begin
    if (i_enable && !i_write) begin
      rdata_r <= memory[i_address];
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_address_in_range :
  assert property (@(posedge i_clk) i_enable |-> (int'(i_address) < DEPTH));

  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_enable));

  a_access_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown({i_write, i_address}));
`endif

endmodule
