// Timing probe at the FFT input, bound into every channel of the Verilator build
module jdb_timing_probe
  import jdb_pkg::*;
#(
    parameter int CHANNEL = 0,
    parameter int LAG_W = 2,
    parameter int FRAC_W = 30,
    parameter int LAST_PAIR = 5,
    parameter int FARROW_CENTRE = 3,
    parameter int HB_DELAY = 59
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_pair_valid,
    input logic               i_issue,
    input logic [  LAG_W-1:0] i_lag,
    input logic [ FRAC_W-1:0] i_frac,
    input logic               i_rot_valid,
    input logic               i_window_open,
    input logic               i_inbuf_room,
    input sym_num_t           i_symbol,
    input logic [EPOCH_W-1:0] i_epoch
);

  import "DPI-C" function void jdb_timing_probe_window(
    input int channel,
    input int symbol,
    input int epoch,
    input bit after_reset,
    input longint position
  );

  // Queue size while no window opens, such as in search
  localparam int KEEP = 1 << 20;

  longint pair_count;
  longint rot_count;
  longint first_index;
  longint position_queue[$];

  // The window's epoch and the first window since the channel reset tell the testbench where
  // a new schedule starts, as an alignment move of any size leaves both unchanged
  logic after_reset_r;

  // We count every stream from the channel reset, so resampler output k is the k-th issue
  // and the k-th derotator output. Pair n of whole and half samples starts at half-band
  // output n, which is centred on input n + HB_DELAY.
  always_ff @(posedge i_clk) begin
    int slot;
    longint position;
    if (!i_rst_n) begin
      pair_count <= 0;
      rot_count <= 0;
      first_index <= 0;
      position_queue.delete();
      after_reset_r <= 1'b1;
    end else begin
      if (i_pair_valid) begin
        pair_count <= pair_count + 1;
      end

      // The integer part of the position is pair pair_count - LAST_PAIR - 1 - lag
      if (i_issue) begin
        position_queue.push_back(
            ((pair_count - longint'(LAST_PAIR + 1) - longint'(i_lag)
              + longint'(FARROW_CENTRE) + longint'(HB_DELAY)) <<< FRAC_W)
            + longint'(i_frac));
      end

      if (i_rot_valid) begin
        rot_count <= rot_count + 1;
      end

      if (i_window_open && i_inbuf_room) begin
        if (rot_count < first_index || rot_count - first_index >= longint'(position_queue.size())) begin
          $error("timing probe: window at output %0d, outputs %0d to %0d held", rot_count,
                 first_index, first_index + longint'(position_queue.size()) - 1);
        end else begin
          slot = int'(rot_count - first_index);
          position = position_queue[slot];
          jdb_timing_probe_window(CHANNEL, int'(i_symbol), int'(i_epoch), after_reset_r, position);
          after_reset_r <= 1'b0;
          for (int index = 0; index < slot; index++) begin
            void'(position_queue.pop_front());
          end
          first_index <= rot_count;
        end
      end else if (position_queue.size() > KEEP) begin
        void'(position_queue.pop_front());
        first_index <= first_index + 1;
      end
    end
  end

endmodule

bind jdb_channel jdb_timing_probe #(
    .CHANNEL(CHANNEL)
) u_timing_probe (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_pair_valid (u_resampler.pair_valid),
    .i_issue      (u_resampler.issue),
    .i_lag        (u_resampler.lag),
    .i_frac       (u_resampler.frac_cur_r),
    .i_rot_valid  (rot_valid),
    .i_window_open(u_window.win_open),
    .i_inbuf_room (inbuf_room),
    .i_symbol     (u_window.symbol_r),
    .i_epoch      (u_window.i_epoch)
);
