// Flat-port wrapper around the discriminator, with the window sums, results and search brought out
module tb_align
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic        [ 2:0] i_state,
    input  logic               i_p2_start,
    input  logic               i_mode,
    input  logic        [15:0] i_symbol,
    input  logic        [34:0] i_tag_other,
    input  logic               i_valid,
    input  logic               i_pad,
    input  logic               i_first,
    input  logic               i_last,
    input  logic        [12:0] i_index,
    input  logic        [35:0] i_bin,
    input  logic        [ 5:0] i_info,
    input  logic        [17:0] i_est_re,
    input  logic        [17:0] i_est_im,
    input  logic               i_est_valid,
    output logic               o_valid,
    output logic        [15:0] o_symbol,
    output logic               o_ok,
    output logic        [ 1:0] o_stage,
    output logic signed [31:0] o_offset,
    output logic               o_solve_start,
    input  logic        [ 1:0] i_peek_window,
    output logic signed [32:0] o_feed_a_re,
    output logic signed [32:0] o_feed_a_im,
    output logic signed [32:0] o_feed_b_re,
    output logic signed [32:0] o_feed_b_im,
    output logic signed [30:0] o_feed_s0,
    output logic signed [30:0] o_feed_s1,
    output logic signed [30:0] o_feed_s2,
    output logic               o_window_valid,
    output logic        [ 1:0] o_window,
    output logic               o_window_ok,
    output logic signed [31:0] o_window_delta,
    output logic               o_search_done,
    output logic               o_search_found,
    output logic        [ 5:0] o_search_candidate,
    output logic               o_apply,
    output logic               o_seed,
    output logic               o_offer_found,
    output logic signed [11:0] o_offer_eps
);

  frame_tag_t tag;
  p2_beat_t beat;
  sc_info_t info;
  iq18_t est;
  align_sums_t feed_sums;

  assign tag = {i_tag_other[34], i_tag_other[33:30], i_symbol, i_mode, i_tag_other[29:0]};
  assign beat = {i_valid, i_pad, i_first, i_last, i_index, i_bin};
  assign info = i_info;
  assign est = {i_est_im, i_est_re};

  jdb_align u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_state    (chan_state_e'(i_state)),
      .i_p2_start (i_p2_start),
      .i_p2_tag   (tag),
      .i_beat     (beat),
      .i_info     (info),
      .i_est      (est),
      .i_est_valid(i_est_valid),
      .o_valid    (o_valid),
      .o_symbol   (o_symbol),
      .o_ok       (o_ok),
      .o_stage    (o_stage),
      .o_offset   (o_offset)
  );

  // Window sums, held from the start of the solve until the next symbol
  assign feed_sums = u_dut.sums_r[i_peek_window];
  assign o_solve_start = u_dut.solve_start_r;
  assign o_feed_a_re = feed_sums.a_re;
  assign o_feed_a_im = feed_sums.a_im;
  assign o_feed_b_re = feed_sums.b_re;
  assign o_feed_b_im = feed_sums.b_im;
  assign o_feed_s0 = feed_sums.s0;
  assign o_feed_s1 = feed_sums.s1;
  assign o_feed_s2 = feed_sums.s2;
  assign o_window_valid = u_dut.solve_valid;
  assign o_window = u_dut.solve_window;
  assign o_window_ok = u_dut.solve_ok;
  assign o_window_delta = u_dut.solve_delta;

  // Path search result of each symbol, in the pulse that writes it
  assign o_search_done = u_dut.u_search.done_r;
  assign o_search_found = u_dut.u_search.done_kept;
  assign o_search_candidate = u_dut.u_search.peak_at_r;

  // Result offered to the seeding rule and the seed, in the cycle that writes d
  assign o_apply = u_dut.apply_r;
  assign o_seed = u_dut.seed;
  assign o_offer_found = u_dut.search_found;
  assign o_offer_eps = u_dut.search_eps;

endmodule
