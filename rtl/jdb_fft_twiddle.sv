// Twiddle multiplier between FFT stages. After stage 0 (LOG2_SIZE 13) it turns the
// difference block of an 8K frame by W8192^n, and after a radix-2^2 pair over blocks of
// 2^LOG2_SIZE it turns offset n of quarter q by W^(n*k), with k = 0, 2, 1, 3. Positions
// advance by one every cycle, so the coefficient is looked up five cycles ahead of its
// sample. The table holds one octant, and the others come from swapping and negating cos
// and sin.
module jdb_fft_twiddle
  import jdb_pkg::*;
  import jdb_fft_pkg::*;
  import jdb_twiddle_pkg::*;
#(
    parameter int LOG2_SIZE = 12
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  fft_sample_t i_data,
    input  block_pos_t  i_pos,
    input  fft_block_t  i_block,
    output fft_sample_t o_data,
    output block_pos_t  o_pos,
    output fft_block_t  o_block
);

  localparam bit AFTER_STAGE0 = (LOG2_SIZE == FFT_LOG2_BLOCK + 1);
  localparam int SIZE = 2 ** LOG2_SIZE;
  localparam int LOG2_EIGHTH = LOG2_SIZE - 3;
  localparam int INDEX_W = LOG2_EIGHTH + 1;
  localparam int COEF_W = TWIDDLE_COS_W + 1;
  localparam int PROD_W = FFT_DATA_W + COEF_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int SHIFT_W = ACC_W - TWIDDLE_FRAC_W;
  localparam int LOOKAHEAD = 5;
  localparam int LATENCY = 3;
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(2 ** TWIDDLE_FRAC_W);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(2 ** (TWIDDLE_FRAC_W - 1));

  typedef logic [LOG2_SIZE-1:0] exponent_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Coefficient pipeline
  block_pos_t ahead_r;
  exponent_t exponent;
  exponent_t exponent_r;
  logic [2:0] octant;
  logic [LOG2_EIGHTH-1:0] offset;
  index_t index_r;
  logic [2:0] index_octant_r;
  twiddle_pair_t pair;
  twiddle_pair_t pair_r;
  logic [2:0] pair_octant_r;
  logic [TWIDDLE_COS_W-1:0] cos_mag;
  logic [TWIDDLE_SIN_W-1:0] sin_mag;
  logic signed [COEF_W-1:0] major;
  logic signed [COEF_W-1:0] minor;
  logic swap;
  logic signed [COEF_W-1:0] coef_re_r;
  logic signed [COEF_W-1:0] coef_im_r;

  // Multiplier
  logic enable;
  logic signed [COEF_W-1:0] mult_re;
  logic signed [COEF_W-1:0] mult_im;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic prod_sat_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic acc_sat_r;
  logic signed [SHIFT_W-1:0] shift_re;
  logic signed [SHIFT_W-1:0] shift_im;
  logic ovf_re;
  logic ovf_im;
  fft_sample_t out_r;
  block_pos_t out_pos_r;
  fft_block_t out_block_r;

  // Exponent of the sample five cycles ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= i_pos + block_pos_t'(LOOKAHEAD);
    end
  end

  if (AFTER_STAGE0) begin : g_exp_linear
    assign exponent = exponent_t'(ahead_r);
  end else begin : g_exp_pair
    logic [1:0] quarter;
    logic [LOG2_SIZE-3:0] step;

    assign quarter = ahead_r[LOG2_SIZE-1:LOG2_SIZE-2];
    assign step = ahead_r[LOG2_SIZE-3:0];

    always_comb begin
      case (quarter)
        2'd1: exponent = exponent_t'({step, 1'b0});
        2'd2: exponent = exponent_t'(step);
        2'd3: exponent = exponent_t'({step, 1'b0}) + exponent_t'(step);
        default: exponent = '0;
      endcase
    end
  end

  // Octant and table index, mirrored in odd octants
  assign octant = exponent_r[LOG2_SIZE-1:LOG2_SIZE-3];
  assign offset = exponent_r[LOG2_EIGHTH-1:0];

  always_ff @(posedge i_clk) begin
    exponent_r <= exponent;
    index_r <= octant[0] ? index_t'(SIZE / 8) - index_t'(offset) : index_t'(offset);
    index_octant_r <= octant;
  end

  // Table lookup
  if (LOG2_SIZE == 13) begin : g_table_8192
    assign pair = TWIDDLE_8192[index_r];
  end else if (LOG2_SIZE == 12) begin : g_table_4096
    assign pair = TWIDDLE_4096[index_r];
  end else if (LOG2_SIZE == 10) begin : g_table_1024
    assign pair = TWIDDLE_1024[index_r];
  end else if (LOG2_SIZE == 8) begin : g_table_256
    assign pair = TWIDDLE_256[index_r];
  end else if (LOG2_SIZE == 6) begin : g_table_64
    assign pair = TWIDDLE_64[index_r];
  end else if (LOG2_SIZE == 4) begin : g_table_16
    assign pair = TWIDDLE_16[index_r];
  end else begin : g_table_missing
    $error("jdb_fft_twiddle: no table for LOG2_SIZE");
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair;
    pair_octant_r <= index_octant_r;
  end

  // Unfold the octant: W = cos - j sin of the full angle
  assign cos_mag = pair_r[TWIDDLE_COS_W-1:0];
  assign sin_mag = pair_r[TWIDDLE_PAIR_W-1:TWIDDLE_COS_W];
  assign swap = pair_octant_r[0] ^ pair_octant_r[1];
  assign major = swap ? COEF_W'(sin_mag) : COEF_W'(cos_mag);
  assign minor = swap ? COEF_W'(cos_mag) : COEF_W'(sin_mag);

  always_ff @(posedge i_clk) begin
    coef_re_r <= (pair_octant_r[2] ^ pair_octant_r[1]) ? -major : major;
    coef_im_r <= pair_octant_r[2] ? minor : -minor;
  end

  // Only the odd block of an 8K frame turns after stage 0
  if (AFTER_STAGE0) begin : g_enable_odd
    assign enable = i_block.odd;
  end else begin : g_enable_all
    assign enable = 1'b1;
  end

  assign mult_re = enable ? coef_re_r : COEF_ONE;
  assign mult_im = enable ? coef_im_r : '0;

  // Products
  always_ff @(posedge i_clk) begin
    prod_rr_r  <= i_data.value.re * mult_re;
    prod_ii_r  <= i_data.value.im * mult_im;
    prod_ri_r  <= i_data.value.re * mult_im;
    prod_ir_r  <= i_data.value.im * mult_re;
    prod_sat_r <= i_data.sat;
  end

  // Sums with the rounding constant
  always_ff @(posedge i_clk) begin
    acc_re_r  <= ACC_W'(prod_rr_r) - ACC_W'(prod_ii_r) + ROUND_HALF;
    acc_im_r  <= ACC_W'(prod_ri_r) + ACC_W'(prod_ir_r) + ROUND_HALF;
    acc_sat_r <= prod_sat_r;
  end

  // Drop the fraction and saturate
  assign shift_re = SHIFT_W'(acc_re_r >>> TWIDDLE_FRAC_W);
  assign shift_im = SHIFT_W'(acc_im_r >>> TWIDDLE_FRAC_W);
  assign ovf_re   = (shift_re > SHIFT_W'(DATA_MAX)) || (shift_re < SHIFT_W'(DATA_MIN));
  assign ovf_im   = (shift_im > SHIFT_W'(DATA_MAX)) || (shift_im < SHIFT_W'(DATA_MIN));

  always_ff @(posedge i_clk) begin
    out_r.sat <= acc_sat_r || ovf_re || ovf_im;
    out_r.value.re <= ovf_re ? (shift_re[SHIFT_W-1] ? DATA_MIN : DATA_MAX)
                             : shift_re[FFT_DATA_W-1:0];
    out_r.value.im <= ovf_im ? (shift_im[SHIFT_W-1] ? DATA_MIN : DATA_MAX)
                             : shift_im[FFT_DATA_W-1:0];
  end

  // Position and block follow the data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r   <= '0;
      out_block_r <= '0;
    end else begin
      out_pos_r <= i_pos - block_pos_t'(LATENCY - 1);
      if (i_pos == block_pos_t'(LATENCY - 1)) begin
        out_block_r <= i_block;
      end
    end
  end

  assign o_data  = out_r;
  assign o_pos   = out_pos_r;
  assign o_block = out_block_r;

`ifndef SYNTHESIS
  // The lookahead relies on positions stepping by one
  a_pos_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_block.valid |-> ahead_r == block_pos_t'(i_pos + block_pos_t'(LOOKAHEAD - 1)));
`endif

endmodule
