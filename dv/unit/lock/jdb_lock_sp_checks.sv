// Read port of the scattered-pilot sums, bound into jdb_lock_sp for the unit test
module jdb_lock_sp_checks (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_include,
    input logic i_sums_re
);

  // Every included beat reads its class sum once, and nothing else reads the register file
  a_sums_read_included :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sums_re == (i_valid && i_include));

endmodule

bind jdb_lock_sp jdb_lock_sp_checks u_checks (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (i_valid),
    .i_include(i_include),
    .i_sums_re(u_sums.i_re)
);
