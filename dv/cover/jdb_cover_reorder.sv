// Symbol bank freed for a stale frame
module jdb_cover_reorder (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_frame_free
);

  c_stale_frame_freed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_free);

endmodule

bind jdb_reorder jdb_cover_reorder u_cover_reorder (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_frame_free (frame_free)
);
