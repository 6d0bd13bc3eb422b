// Formal harness for jdb_fft_tagq: order, cut and discard marks of a tracked tag
module jdb_fft_tagq_formal
  import jdb_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_push,
    input frame_tag_t i_tag,
    input logic       i_cut,
    input logic [1:0] i_discard,
    input logic       i_pop,
    input logic       i_pick
);

  frame_tag_t o_tag;
  logic o_discard;
  logic o_empty;

  jdb_fft_tagq #(
      .NUM_CHANNELS(2),
      .DEPTH       (DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (i_push),
      .i_tag    (i_tag),
      .i_cut    (i_cut),
      .i_discard(i_discard),
      .i_pop    (i_pop),
      .o_tag    (o_tag),
      .o_discard(o_discard),
      .o_empty  (o_empty)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Reference count of tags held
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // The FFT pops only a frame it holds, pushes into a full queue only while popping,
  // and cuts only a frame that is entering or held
  always_comb begin
    if (i_rst_n) begin
      assume (!i_pop || held_r != '0);
      assume (!i_push || held_r != COUNT_W'(DEPTH) || i_pop);
      assume (!i_cut || i_push || held_r != '0);
    end
  end

  // Tracked tag
  // The tag pushed while i_pick is high is followed. We count the tags ahead of it, note
  // whether a younger one has been pushed, and collect the cut and discard marks it must
  // carry once it is at the head.
  logic tracking_r;
  frame_tag_t tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic younger_r;
  logic cut_r;
  logic discard_r;
  logic tracked_head;
  logic tracked_out;
  logic discard_now;

  assign tracked_head = tracking_r && (ahead_r == '0);
  assign tracked_out = tracked_head && i_pop;
  assign discard_now = i_discard[tracked_r.channel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      tracked_r <= '0;
      ahead_r <= '0;
      younger_r <= 1'b0;
      cut_r <= 1'b0;
      discard_r <= 1'b0;
    end else if (tracking_r) begin
      if (tracked_out) begin
        tracking_r <= 1'b0;
      end
      if (i_pop && ahead_r != '0) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (i_push) begin
        younger_r <= 1'b1;
      end
      if (i_cut && !i_push && !younger_r) begin
        cut_r <= 1'b1;
      end
      if (discard_now) begin
        discard_r <= 1'b1;
      end
    end else if (i_push && i_pick) begin
      tracking_r <= 1'b1;
      tracked_r <= i_tag;
      ahead_r <= held_r - COUNT_W'(i_pop);
      younger_r <= 1'b0;
      cut_r <= i_tag.cut || i_cut;
      discard_r <= i_discard[i_tag.channel];
    end
  end

  // Properties
  frame_tag_t expected;

  always_comb begin
    expected = tracked_r;
    expected.cut = cut_r;
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (o_empty == (held_r == '0));
      assert (!tracking_r || ahead_r < held_r);
      assert (!tracked_head || o_tag == expected);
      assert (!tracked_head || o_discard == (discard_r || discard_now));
    end
  end

endmodule
