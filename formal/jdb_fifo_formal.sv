// Formal harness for jdb_fifo: count, flags and a tracked word
module jdb_fifo_formal #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  logic o_ready;
  logic o_valid;
  logic [WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;
  logic push;
  logic pop;

  jdb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Previous cycle
  logic checked_r;
  logic [COUNT_W-1:0] count_r;
  logic push_r;
  logic pop_r;

  always_ff @(posedge i_clk) begin
    checked_r <= started_r && i_rst_n;
    count_r <= o_count;
    push_r <= push;
    pop_r <= pop;
  end

  // Tracked word
  // The word pushed while i_pick is high is followed, and the words ahead of it counted down.
  logic tracking_r;
  logic [WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r <= '0;
      tracked_r <= '0;
    end else if (tracking_r) begin
      if (pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end else if (push && i_pick) begin
      tracking_r <= 1'b1;
      tracked_r <= i_data;
      ahead_r <= o_count - COUNT_W'(pop);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (o_count <= COUNT_W'(DEPTH));
      assert (o_valid == (o_count != '0));
      assert (o_ready == (o_count != COUNT_W'(DEPTH)));
      assert (!tracking_r || ahead_r < o_count);
      assert (!(tracking_r && pop && ahead_r == '0) || o_data == tracked_r);
    end
    if (checked_r && i_rst_n) begin
      assert (o_count == count_r + COUNT_W'(push_r) - COUNT_W'(pop_r));
    end
  end

endmodule
