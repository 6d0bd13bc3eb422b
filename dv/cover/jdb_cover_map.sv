// Commit cover points of one channel's map
module jdb_cover_map #(
    parameter int SYMBOL_W = 16
) (
    input logic i_clk,
    input logic i_chan_rst_n,
    input logic i_pilot_lock,
    input logic i_fill,
    input logic i_apply,
    input logic i_on_time,
    input logic [SYMBOL_W-1:0] i_sym_symbol,
    input logic i_p2_start,
    input logic [SYMBOL_W-1:0] i_p2_symbol,
    input logic i_commit,
    input logic i_cancel,
    input logic i_pending,
    input logic i_shadow_draining
);

  logic pilot_lock_r;
  logic switched_r;
  logic [SYMBOL_W-1:0] switch_symbol_r;
  logic [SYMBOL_W-1:0] p2_symbol_r;

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      pilot_lock_r <= 1'b0;
      switched_r <= 1'b0;
    end else begin
      pilot_lock_r <= i_pilot_lock;
      if (i_apply) begin
        switched_r <= i_on_time;
        switch_symbol_r <= i_sym_symbol;
      end
      if (i_p2_start) begin
        p2_symbol_r <= i_p2_symbol;
      end
    end
  end

  // Lock is declared by the pass 2 of the symbol that the last on-time commit switched
  c_switch_on_lock_symbol :
  cover property (@(posedge i_clk) disable iff (!i_chan_rst_n)
      pilot_lock_r && i_fill && switched_r && (p2_symbol_r == switch_symbol_r));

  c_commit_late :
  cover property (@(posedge i_clk) disable iff (!i_chan_rst_n) i_apply && !i_on_time);

  c_commit_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_chan_rst_n) i_cancel && i_pending && !i_apply);

  c_commit_shadow_locked :
  cover property (@(posedge i_clk) disable iff (!i_chan_rst_n) i_commit && !i_cancel && i_shadow_draining);

endmodule

bind jdb_map jdb_cover_map #(
    .SYMBOL_W ($bits(i_sym_tag.symbol))
) u_cover_map (
    .i_clk             (i_clk),
    .i_chan_rst_n      (i_chan_rst_n),
    .i_pilot_lock      (i_state == CH_PILOT_LOCK),
    .i_fill            (i_state == CH_FILL),
    .i_apply           (apply),
    .i_on_time         (!(search_seen_r || searching || (i_sym_tag.symbol != commit_symbol_r))),
    .i_sym_symbol      (i_sym_tag.symbol),
    .i_p2_start        (i_p2_start),
    .i_p2_symbol       (i_p2_tag.symbol),
    .i_commit          (i_commit.commit),
    .i_cancel          (i_commit.cancel),
    .i_pending         (pending_r),
    .i_shadow_draining (inflight_r[shadow] != '0)
);
