// Frame tags beside the FFT pipeline, oldest first. Besides push and pop, a cut marks the
// youngest tag (the frame still entering) and a channel discard marks every tag of that
// channel, including one pushed in the same cycle.
module jdb_fft_tagq
  import jdb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int DEPTH = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_push,
    input  frame_tag_t                    i_tag,
    input  logic                          i_cut,
    input  logic       [NUM_CHANNELS-1:0] i_discard,
    input  logic                          i_pop,
    output frame_tag_t                    o_tag,
    output logic                          o_discard,
    output logic                          o_empty
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);

  frame_tag_t [DEPTH-1:0] tag_r;
  logic [DEPTH-1:0] discard_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [FILL_W-1:0] count_r;
  logic [PTR_W-1:0] youngest;

  function automatic logic channel_discard(input logic [NUM_CHANNELS-1:0] discard,
                                           input logic channel);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(channel) == c) begin
        hit = discard[c];
      end
    end
    return hit;
  endfunction

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("jdb_fft_tagq: DEPTH must be a power of two");
  end

  assign youngest = wr_ptr_r - 1'b1;
  assign o_empty = (count_r == '0);
  assign o_tag = tag_r[rd_ptr_r];
  assign o_discard = discard_r[rd_ptr_r] || channel_discard(i_discard, tag_r[rd_ptr_r].channel);

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + FILL_W'(i_push) - FILL_W'(i_pop);
    end
  end

  // Entries, with the cut and discard marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (channel_discard(i_discard, tag_r[i].channel)) begin
          discard_r[i] <= 1'b1;
        end
      end
      if (i_push) begin
        discard_r[wr_ptr_r] <= channel_discard(i_discard, i_tag.channel);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      tag_r[wr_ptr_r] <= i_tag;
      tag_r[wr_ptr_r].cut <= i_tag.cut || i_cut;
    end else if (i_cut && !o_empty) begin
      tag_r[youngest].cut <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic full;

  assign full = (count_r == FILL_W'(DEPTH));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && full |-> i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_cut_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut |-> i_push || !o_empty);

  // Tracked tags
  // Each pushed tag is followed to its pop by the first idle tracker, and one more tracker
  // than entries keeps one idle for a push into a full queue. A tag must reach the head after
  // every tag pushed before it, carry the cuts made while it was the youngest, and be marked
  // for discard if its channel was discarded at any time since its push.
  localparam int TRACKS = DEPTH + 1;

  logic [TRACKS-1:0] track_on_r;
  frame_tag_t track_tag_r[TRACKS];
  logic [FILL_W-1:0] track_ahead_r[TRACKS];
  logic [TRACKS-1:0] track_younger_r;
  logic [TRACKS-1:0] track_cut_r;
  logic [TRACKS-1:0] track_discard_r;
  logic [TRACKS-1:0] track_take;

  always_comb begin
    track_take = '0;
    for (int k = 0; k < TRACKS; k++) begin
      if (i_push && !track_on_r[k] && (track_take == '0)) begin
        track_take[k] = 1'b1;
      end
    end
  end

  for (genvar k = 0; k < TRACKS; k++) begin : g_track
    logic head;
    frame_tag_t expected;
    logic expected_discard;

    assign head = track_on_r[k] && (track_ahead_r[k] == '0);
    assign expected_discard = track_discard_r[k] || channel_discard(
        i_discard, track_tag_r[k].channel
    );

    always_comb begin
      expected = track_tag_r[k];
      expected.cut = track_cut_r[k];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        track_on_r[k] <= 1'b0;
        track_tag_r[k] <= '0;
        track_ahead_r[k] <= '0;
        track_younger_r[k] <= 1'b0;
        track_cut_r[k] <= 1'b0;
        track_discard_r[k] <= 1'b0;
      end else if (track_on_r[k]) begin
        if (head && i_pop) begin
          track_on_r[k] <= 1'b0;
        end
        if (i_pop && (track_ahead_r[k] != '0)) begin
          track_ahead_r[k] <= track_ahead_r[k] - 1'b1;
        end
        if (i_push) begin
          track_younger_r[k] <= 1'b1;
        end
        if (i_cut && !i_push && !track_younger_r[k]) begin
          track_cut_r[k] <= 1'b1;
        end
        if (channel_discard(i_discard, track_tag_r[k].channel)) begin
          track_discard_r[k] <= 1'b1;
        end
      end else if (track_take[k]) begin
        track_on_r[k] <= 1'b1;
        track_tag_r[k] <= i_tag;
        track_ahead_r[k] <= count_r - FILL_W'(i_pop);
        track_younger_r[k] <= 1'b0;
        track_cut_r[k] <= i_tag.cut || i_cut;
        track_discard_r[k] <= channel_discard(i_discard, i_tag.channel);
      end
    end

    a_track_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_on_r[k] |-> track_ahead_r[k] < count_r);
    a_track_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> o_tag == expected);
    a_track_discard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> o_discard == expected_discard);
  end
`endif

endmodule
