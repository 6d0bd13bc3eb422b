// Every jdb_fft_twiddle variant of the FFT on one input stream, for test-fft
module tb_twiddle
  import jdb_pkg::*;
  import jdb_fft_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  fft_sample_t i_data,
    input  block_pos_t  i_pos,
    input  fft_block_t  i_block,
    output fft_sample_t o_data_8192,
    output fft_sample_t o_data_4096,
    output fft_sample_t o_data_1024,
    output fft_sample_t o_data_256,
    output fft_sample_t o_data_64,
    output fft_sample_t o_data_16,
    output block_pos_t  o_pos
);

  localparam int VARIANTS = 6;
  localparam int LOG2_SIZES[VARIANTS] = '{13, 12, 10, 8, 6, 4};

  fft_sample_t out_data [VARIANTS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Positions and blocks agree across variants, so only the first position is read
  block_pos_t  out_pos  [VARIANTS];
  fft_block_t  out_block[VARIANTS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar v = 0; v < VARIANTS; v++) begin : g_variant
    jdb_fft_twiddle #(
        .LOG2_SIZE(LOG2_SIZES[v])
    ) u_twiddle (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (i_data),
        .i_pos  (i_pos),
        .i_block(i_block),
        .o_data (out_data[v]),
        .o_pos  (out_pos[v]),
        .o_block(out_block[v])
    );
  end

  assign o_data_8192 = out_data[0];
  assign o_data_4096 = out_data[1];
  assign o_data_1024 = out_data[2];
  assign o_data_256 = out_data[3];
  assign o_data_64 = out_data[4];
  assign o_data_16 = out_data[5];
  assign o_pos = out_pos[0];

endmodule
