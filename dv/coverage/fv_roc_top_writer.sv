// Writes the coverage of a top-level test when its model is finished.
module fv_roc_top_writer;

  import "DPI-C" function void fv_coverage_write();

  final fv_coverage_write();

endmodule

bind fv_roc_top fv_roc_top_writer u_coverage_writer ();
