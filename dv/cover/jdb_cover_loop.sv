// Clock offset reversal while tracking, seen on the timing loop's resampler step
module jdb_cover_loop (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input logic i_tracking,
    input logic signed [31:0] i_step_offset
);

  // 5 ppm of the nominal step (2^31), so that noise around a zero offset does not count
  localparam logic signed [31:0] OFFSET_MARK = 32'sd10737;

  logic was_fast_r;
  logic was_slow_r;
  logic fast;
  logic slow;

  assign fast = i_tracking && (i_step_offset > OFFSET_MARK);
  assign slow = i_tracking && (i_step_offset < -OFFSET_MARK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      was_fast_r <= 1'b0;
      was_slow_r <= 1'b0;
    end else begin
      was_fast_r <= was_fast_r || fast;
      was_slow_r <= was_slow_r || slow;
    end
  end

  c_clock_offset_reversal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      (was_fast_r && slow) || (was_slow_r && fast));

endmodule

bind jdb_loop jdb_cover_loop u_cover_loop (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_restart     (search_entry || i_acq_found),
    .i_tracking    (i_state == CH_TRACK),
    .i_step_offset (step_offset_r)
);
