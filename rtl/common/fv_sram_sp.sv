// Single-port SRAM wrapper over the IHP SG13G2 macros.
module fv_sram_sp #(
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

  localparam bit RING_BANK = (DEPTH == 512) && (WIDTH == 64);
  localparam bit INDEX_BANK = (DEPTH == 1024) && (WIDTH == 16);
  localparam bit STORE_BANK = (DEPTH == 1024) && (WIDTH == 64);
  localparam bit TABLE_BANK = (DEPTH == 256) && (WIDTH == 64);

  // SIZE CHECK
  if (!RING_BANK && !INDEX_BANK && !STORE_BANK && !TABLE_BANK) begin : g_size_error
    $fatal(1, "fv_sram_sp: no macro of %0d x %0d", DEPTH, WIDTH);
  end

`ifdef SYNTHESIS
  // MACROS
  // The delay pin is tied high as the macro datasheet recommends. The read enable is low during
  // writes, so the output holds the last read word as the simulation model does.
  logic memory_enable;
  logic write_enable;
  logic read_enable;

  assign memory_enable = i_enable;
  assign write_enable  = i_enable && i_write;
  assign read_enable   = i_enable && !i_write;

  if (RING_BANK) begin : g_ring_bank
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (memory_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_address),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (INDEX_BANK) begin : g_index_bank
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (memory_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_address),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (STORE_BANK) begin : g_store_bank
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (memory_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_address),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (TABLE_BANK) begin : g_table_bank
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (memory_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_address),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end
`else
  // SIMULATION MODEL
  fv_sram_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .i_clk    (i_clk),
      .i_enable (i_enable),
      .i_write  (i_write),
      .i_address(i_address),
      .i_wdata  (i_wdata),
      .o_rdata  (o_rdata)
  );
`endif

endmodule
