// Writes the coverage data of a Verilator model when the harness calls final()
module jdb_cov_dump;
  import "DPI-C" context function void jdb_cov_arm();
  import "DPI-C" context function void jdb_cov_write();

  initial jdb_cov_arm();
  final jdb_cov_write();
endmodule

`ifdef JDB_COV_TOP
bind `JDB_COV_TOP jdb_cov_dump u_cov_dump ();
`endif
