// Readout chip feeding the cluster engine over its link, for the chained test.
module fv_chain_top
  import fv_pkg::*;
(
  // READOUT CHIP
  input  logic                              i_roc_clk,
  input  logic                              i_roc_rst_n,
  input  logic                              i_bc_strobe,
  input  logic [PIXELS-1:0]                 i_fe_hit,
  input  logic [PIXELS-1:0][   TOA_W-1:0]   i_fe_toa,
  input  logic [PIXELS-1:0][   TOT_W-1:0]   i_fe_tot,
  input  logic [PIXELS-1:0][   CAL_W-1:0]   i_fe_cal,
  output logic [PIXELS-1:0]                 o_inject,
  input  logic [COMMAND_W-1:0]              i_command,
  input  logic [         2:0]               i_roc_i2c_address,
  input  logic                              i_roc_scl,
  input  logic                              i_roc_sda,
  output logic                              o_roc_sda_oe,
  output logic                              o_busy,

  // LINK, observed only
  output logic [LINK_W-1:0]                 o_link_word,
  output logic                              o_link_valid,

  // CLUSTER ENGINE
  input  logic                              i_cluster_clk,
  input  logic                              i_cluster_rst_n,
  output logic [LINK_W-1:0]                 o_word,
  output logic                              o_valid,
  input  logic                              i_ready,
  input  logic [         2:0]               i_cluster_i2c_address,
  input  logic                              i_cluster_scl,
  input  logic                              i_cluster_sda,
  output logic                              o_cluster_sda_oe
);

  fv_roc_top u_roc (
    .i_clk         (i_roc_clk),
    .i_rst_n       (i_roc_rst_n),
    .i_bc_strobe   (i_bc_strobe),
    .i_fe_hit      (i_fe_hit),
    .i_fe_toa      (i_fe_toa),
    .i_fe_tot      (i_fe_tot),
    .i_fe_cal      (i_fe_cal),
    .o_inject      (o_inject),
    .i_command     (i_command),
    .i_i2c_address (i_roc_i2c_address),
    .i_scl         (i_roc_scl),
    .i_sda         (i_roc_sda),
    .o_sda_oe      (o_roc_sda_oe),
    .o_link_word   (o_link_word),
    .o_link_valid  (o_link_valid),
    .o_busy        (o_busy)
  );

  fv_cluster_top u_cluster (
    .i_clk         (i_cluster_clk),
    .i_rst_n       (i_cluster_rst_n),
    .i_link_word   (o_link_word),
    .i_link_valid  (o_link_valid),
    .o_word        (o_word),
    .o_valid       (o_valid),
    .i_ready       (i_ready),
    .i_i2c_address (i_cluster_i2c_address),
    .i_scl         (i_cluster_scl),
    .i_sda         (i_cluster_sda),
    .o_sda_oe      (o_cluster_sda_oe)
  );

endmodule
