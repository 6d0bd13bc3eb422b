// Output FIFO and AXI4-Stream master. Beats go into a 128-entry register file, a small
// skid queue hides its read latency, and the final register drives the stream. That
// register only answers to the global reset, so a beat on offer when the channel is
// reset stays on offer, unchanged, until it is taken.
module jdb_out
  import jdb_pkg::*;
#(
    localparam int TDATA_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst_n,
    input logic i_valid,
    input eq_beat_t i_beat,
    output logic o_space_ok,
    output logic o_axis_tvalid,
    input logic i_axis_tready,
    output logic [TDATA_W-1:0] o_axis_tdata,
    output logic o_axis_tlast,
    output logic [15:0] o_axis_tuser,
    output logic o_symbol_out
);

  localparam int BEAT_W = $bits(eq_beat_t);
  localparam int PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int FILL_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int SKID_DEPTH = 4;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int SPACE_MIN = P2_PIPE_MAX + 1;
  // The symbol number goes out on tuser and the last flag on tlast
  localparam int TDATA_PAD_W = TDATA_W - (BEAT_W - SYM_W - 1);

  logic fifo_rst_n;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [FILL_W-1:0] count_r;
  logic push;
  logic read_go;
  logic read_pending_r;
  eq_beat_t read_data;
  logic skid_ready;
  logic skid_valid;
  logic skid_pop;
  eq_beat_t skid_beat;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic load;
  logic accept;
  logic [FILL_W-1:0] free_next;

  // The channel reset empties everything up to the stream register
  assign fifo_rst_n = i_rst_n && i_chan_rst_n;

  assign push = i_valid && fifo_rst_n;
  assign read_go = (count_r != '0) && (32'(skid_count) + 32'(read_pending_r) < SKID_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!fifo_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      read_pending_r <= 1'b0;
      o_space_ok <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_go) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + FILL_W'(push) - FILL_W'(read_go);
      read_pending_r <= read_go;
      o_space_ok <= (free_next >= FILL_W'(SPACE_MIN));
    end
  end

  assign free_next = FILL_W'(OUT_FIFO_DEPTH) - (count_r + FILL_W'(push) - FILL_W'(read_go));

  jdb_rf_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_beat),
      .i_re   (read_go),
      .i_raddr(rd_ptr_r),
      .i_drop (1'b0),
      .o_rdata(read_data)
  );

  jdb_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(read_pending_r),
      .o_ready(skid_ready),
      .i_data (read_data),
      .o_valid(skid_valid),
      .i_ready(skid_pop),
      .o_data (skid_beat),
      .o_count(skid_count)
  );

  // Stream register, global reset only
  assign accept = o_axis_tvalid && i_axis_tready;
  assign load = skid_valid && fifo_rst_n && (!o_axis_tvalid || i_axis_tready);
  assign skid_pop = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axis_tvalid <= 1'b0;
      o_axis_tlast  <= 1'b0;
    end else begin
      if (load) begin
        o_axis_tvalid <= 1'b1;
        o_axis_tlast  <= skid_beat.last;
      end else if (accept) begin
        o_axis_tvalid <= 1'b0;
      end
    end
  end

  // The counter and the interrupt status take the handshake itself, so that the
  // interrupt rises two cycles after the last beat is taken
  assign o_symbol_out = accept && o_axis_tlast;

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_axis_tdata <= {
        TDATA_PAD_W'(0),
        skid_beat.kind,
        skid_beat.index,
        skid_beat.reliability,
        skid_beat.value.im,
        skid_beat.value.re
      };
      o_axis_tuser <= skid_beat.symbol;
    end
  end

`ifndef SYNTHESIS
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid && !i_axis_tready
      |=> o_axis_tvalid && $stable({o_axis_tdata, o_axis_tlast, o_axis_tuser}));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!fifo_rst_n)
      i_valid |-> count_r < FILL_W'(OUT_FIFO_DEPTH) || read_go);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!fifo_rst_n) count_r <= FILL_W'(OUT_FIFO_DEPTH));

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!fifo_rst_n) read_pending_r |-> skid_ready);

  // Beats pushed since the last channel reset and not yet in the stream register
  logic [FILL_W:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!fifo_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + (FILL_W + 1)'(push) - (FILL_W + 1)'(load);
    end
  end

  a_load_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> owed_r != '0);

  // The beats of a symbol leave together, unless a channel reset cuts the symbol short.
  // A beat loaded before a channel reset may still be taken after it, and it then
  // opens no symbol.
  logic cut_r;
  logic mid_symbol_r;
  sym_num_t mid_tuser_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= 1'b0;
      mid_symbol_r <= 1'b0;
    end else begin
      if (!i_chan_rst_n) begin
        cut_r <= 1'b1;
      end else if (load) begin
        cut_r <= 1'b0;
      end
      if (!i_chan_rst_n) begin
        mid_symbol_r <= 1'b0;
      end else if (accept) begin
        mid_symbol_r <= !o_axis_tlast && !cut_r;
      end
    end
    if (accept) begin
      mid_tuser_r <= o_axis_tuser;
    end
  end

  a_symbol_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid && mid_symbol_r |-> o_axis_tuser == mid_tuser_r);
`endif

endmodule
