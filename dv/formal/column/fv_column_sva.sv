// Progress bound of the column token bus, bound into every column.
module fv_column_sva
  import fv_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [ ROWS-1:0] request,
    input logic [ ROWS-1:0] grant,
    input logic             read,
    input logic [ROW_W-1:0] token_r
);

  localparam int WAIT_W = ROW_W + 1;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // READS WAITED PER ROW
  logic [ROWS-1:0][WAIT_W-1:0] reads_waited_r;

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (!i_rst_n || !request[row] || grant[row]) begin
        reads_waited_r[row] <= '0;
      end else if (read) begin
        reads_waited_r[row] <= reads_waited_r[row] + WAIT_W'(1);
      end
    end
  end

  // PROGRESS BOUND
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [ROW_W-1:0] token_distance;
    assign token_distance = ROW_W'(row) - token_r;

    p_read_within_rows :
    assert property (int'(reads_waited_r[row]) < ROWS);

    p_token_closer :
    assert property ((reads_waited_r[row] != '0) |->
                     (int'(reads_waited_r[row]) + int'(token_distance) < ROWS));
  end

endmodule

bind fv_column fv_column_sva u_column_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .request(request),
    .grant  (grant),
    .read   (read),
    .token_r(token_r)
);
