// Writes the coverage of a cluster engine test when its model is finished.
module fv_cluster_top_writer;

  import "DPI-C" function void fv_coverage_write();

  final fv_coverage_write();

endmodule

bind fv_cluster_top fv_cluster_top_writer u_coverage_writer ();
