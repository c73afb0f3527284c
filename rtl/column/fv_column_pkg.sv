// Widths local to the column readout.
package fv_column_pkg;

  localparam int LOST_COUNT_W = 8;  // per-pixel lost-hit counter
  localparam int COLUMN_COUNT_W = $clog2(fv_pkg::ROWS + 2);  // 0 to 17 events of one column
  localparam int READOUT_COUNT_W = $clog2(fv_pkg::COLUMNS * (fv_pkg::ROWS + 1) + 1);
  localparam int BACKLOG_W = 16;  // count steps not yet reported

endpackage
