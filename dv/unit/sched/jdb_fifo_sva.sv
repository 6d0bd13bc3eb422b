// Checker bound into every jdb_fifo of the scheduler test
module jdb_fifo_sva #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               o_ready,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count
);

  logic push;
  logic pop;

  // Tracked word
  // One pushed word at a time, picked at random, is followed through the queue. The words
  // ahead of it are counted down as they pop, so it must be the word popped when none are left.
  logic tracking_r;
  logic [WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic pick;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    pick <= ($urandom_range(0, 3) == 0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r <= '0;
    end else if (tracking_r) begin
      if (pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end else if (push && pick) begin
      tracking_r <= 1'b1;
      tracked_r <= i_data;
      ahead_r <= o_count - COUNT_W'(pop);
    end
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(DEPTH));

  a_valid_iff_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_count != '0));

  a_ready_iff_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (o_count != COUNT_W'(DEPTH)));

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_count == $past(o_count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < o_count);

  a_tracked_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracking_r && pop && ahead_r == '0 |-> o_data == tracked_r);

endmodule
