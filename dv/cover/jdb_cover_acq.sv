// Blind search cover point, bound into every acquisition block
module jdb_cover_acq (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_blind_hit,
    input logic i_prefix_is_rolloff
);

  c_rolloff_eq_prefix :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_blind_hit && i_prefix_is_rolloff);

endmodule

bind jdb_acq jdb_cover_acq u_cover_acq (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_blind_hit         ((state_r == ACQ_BLIND) && blind_hit),
    .i_prefix_is_rolloff (blind_prefix == i_cfg.rolloff)
);
