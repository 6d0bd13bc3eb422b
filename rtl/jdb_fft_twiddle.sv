// Twiddle multiplier between FFT stages. After stage 0 (LOG2_SIZE 13) it turns the
// difference block of an 8K frame by W8192^n, and after a radix-2^2 pair over blocks of
// 2^LOG2_SIZE it turns offset n of quarter q by W^(n*k), with k = 0, 2, 1, 3. We look the
// coefficient up in a first-octant table and unfold it by swapping and negating cos and
// sin. Octants of 1,024 points and more are rebuilt from a coarse and a fine table by
// angle addition, which gives exactly the values of the full table.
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
  localparam int OCTANT_W = 3;
  localparam int LOG2_EIGHTH = LOG2_SIZE - OCTANT_W;
  localparam int INDEX_W = LOG2_EIGHTH + 1;
  localparam int COEF_W = TWIDDLE_COS_W + 1;
  localparam int PROD_W = FFT_DATA_W + COEF_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int SHIFT_W = ACC_W - TWIDDLE_FRAC_W;
  localparam bit FACTORED = (LOG2_SIZE >= 10);
  localparam int REBUILD_LATENCY = FACTORED ? 2 : 0;
  // Ahead, exponent, index, pair and coefficient registers
  localparam int COEF_LATENCY = 5;
  localparam int LOOKAHEAD = COEF_LATENCY + REBUILD_LATENCY;
  localparam int LATENCY = 3;
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(2 ** TWIDDLE_FRAC_W);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(2 ** (TWIDDLE_FRAC_W - 1));

  typedef logic [LOG2_SIZE-1:0] exponent_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [OCTANT_W-1:0] octant_t;

  // Coefficient pipeline
  block_pos_t ahead_r;
  exponent_t exponent;
  exponent_t exponent_r;
  octant_t octant;
  logic [LOG2_EIGHTH-1:0] offset;
  index_t index_r;
  octant_t index_octant_r;
  twiddle_pair_t pair;
  twiddle_pair_t pair_r;
  octant_t pair_octant_r;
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

  // Exponent of the sample LOOKAHEAD cycles ahead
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
  assign octant = exponent_r[LOG2_SIZE-1:LOG2_EIGHTH];
  assign offset = exponent_r[LOG2_EIGHTH-1:0];

  always_ff @(posedge i_clk) begin
    exponent_r <= exponent;
    index_r <= octant[0] ? index_t'(SIZE / 8) - index_t'(offset) : index_t'(offset);
    index_octant_r <= octant;
  end

  // Table lookup
  if (!FACTORED) begin : g_direct
    if (LOG2_SIZE == 8) begin : g_table_256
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

  end else begin : g_factored
    localparam int FINE_LOG2 = (LOG2_SIZE == 13) ? TWIDDLE_8192_FINE_LOG2 :
        (LOG2_SIZE == 12) ? TWIDDLE_4096_FINE_LOG2 : TWIDDLE_1024_FINE_LOG2;
    localparam int COARSE_INDEX_W = INDEX_W - FINE_LOG2;
    localparam int HIGH_COS_W = TWIDDLE_COARSE_COS_W - TWIDDLE_COARSE_LOW_W;
    localparam int HIGH_SIN_W = TWIDDLE_COARSE_SIN_W - TWIDDLE_COARSE_LOW_W;
    localparam int DROP_PROD_W = HIGH_COS_W + TWIDDLE_FINE_DROP_W;
    localparam int SIN_PROD_W = HIGH_COS_W + TWIDDLE_FINE_SIN_W;
    localparam int PRODUCT_SHIFT = 2 * TWIDDLE_PART_FRAC_W - TWIDDLE_COARSE_LOW_W -
        TWIDDLE_FRAC_W - TWIDDLE_GUARD_W;
    localparam int BASE_SHIFT = TWIDDLE_FRAC_W + TWIDDLE_GUARD_W - TWIDDLE_PART_FRAC_W;
    localparam int SUM_W = TWIDDLE_FRAC_W + TWIDDLE_GUARD_W + 1;

    logic [COARSE_INDEX_W-1:0] coarse_index;
    logic [FINE_LOG2-1:0] fine_index;
    twiddle_coarse_t coarse;
    twiddle_fine_t fine;
    twiddle_fix_t fix;
    twiddle_coarse_t coarse_r;
    twiddle_fine_t fine_r;
    twiddle_fix_t part_fix_r;
    octant_t part_octant_r;
    logic [TWIDDLE_COARSE_COS_W-1:0] coarse_cos;
    logic [TWIDDLE_COARSE_SIN_W-1:0] coarse_sin;
    logic [HIGH_COS_W-1:0] high_cos;
    logic [HIGH_SIN_W-1:0] high_sin;
    logic [TWIDDLE_FINE_DROP_W-1:0] fine_drop;
    logic [TWIDDLE_FINE_SIN_W-1:0] fine_sin;
    /* verilator lint_off UNUSEDSIGNAL */
    // Products keep their bits from PRODUCT_SHIFT up
    logic [DROP_PROD_W-1:0] full_cos_drop;
    logic [DROP_PROD_W-1:0] full_sin_drop;
    logic [SIN_PROD_W-1:0] full_sin_sin;
    logic [SIN_PROD_W-1:0] full_cos_sin;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SUM_W-1:0] base_cos_r;
    logic [SUM_W-1:0] base_sin_r;
    logic [SUM_W-1:0] prod_cos_drop_r;
    logic [SUM_W-1:0] prod_sin_drop_r;
    logic [SUM_W-1:0] prod_sin_sin_r;
    logic [SUM_W-1:0] prod_cos_sin_r;
    twiddle_fix_t prod_fix_r;
    octant_t prod_octant_r;
    /* verilator lint_off UNUSEDSIGNAL */
    // The guard bits are dropped
    logic [SUM_W-1:0] cos_sum;
    logic [SUM_W-1:0] sin_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    // Coarse, fine and fix lookup
    assign coarse_index = index_r[INDEX_W-1:FINE_LOG2];
    assign fine_index   = index_r[FINE_LOG2-1:0];

    if (LOG2_SIZE == 13) begin : g_table_8192
      assign coarse = TWIDDLE_8192_COARSE[coarse_index];
      assign fine   = TWIDDLE_8192_FINE[fine_index];
      assign fix    = TWIDDLE_8192_FIX[index_r];
    end else if (LOG2_SIZE == 12) begin : g_table_4096
      assign coarse = TWIDDLE_4096_COARSE[coarse_index];
      assign fine   = TWIDDLE_4096_FINE[fine_index];
      assign fix    = TWIDDLE_4096_FIX[index_r];
    end else if (LOG2_SIZE == 10) begin : g_table_1024
      assign coarse = TWIDDLE_1024_COARSE[coarse_index];
      assign fine   = TWIDDLE_1024_FINE[fine_index];
      assign fix    = TWIDDLE_1024_FIX[index_r];
    end else begin : g_table_missing
      $error("jdb_fft_twiddle: no table for LOG2_SIZE");
    end

    always_ff @(posedge i_clk) begin
      coarse_r <= coarse;
      fine_r <= fine;
      part_fix_r <= fix;
      part_octant_r <= index_octant_r;
    end

    // Angle addition products, on the coarse factor without its low bits
    assign coarse_cos = coarse_r[TWIDDLE_COARSE_COS_W-1:0];
    assign coarse_sin = coarse_r[TWIDDLE_COARSE_W-1:TWIDDLE_COARSE_COS_W];
    assign high_cos = coarse_cos[TWIDDLE_COARSE_COS_W-1:TWIDDLE_COARSE_LOW_W];
    assign high_sin = coarse_sin[TWIDDLE_COARSE_SIN_W-1:TWIDDLE_COARSE_LOW_W];
    assign fine_drop = fine_r[TWIDDLE_FINE_DROP_W-1:0];
    assign fine_sin = fine_r[TWIDDLE_FINE_W-1:TWIDDLE_FINE_DROP_W];
    assign full_cos_drop = DROP_PROD_W'(high_cos) * DROP_PROD_W'(fine_drop);
    assign full_sin_drop = DROP_PROD_W'(high_sin) * DROP_PROD_W'(fine_drop);
    assign full_sin_sin = SIN_PROD_W'(high_sin) * SIN_PROD_W'(fine_sin);
    assign full_cos_sin = SIN_PROD_W'(high_cos) * SIN_PROD_W'(fine_sin);

    always_ff @(posedge i_clk) begin
      base_cos_r <= SUM_W'(coarse_cos) << BASE_SHIFT;
      base_sin_r <= SUM_W'(coarse_sin) << BASE_SHIFT;
      prod_cos_drop_r <= SUM_W'(full_cos_drop >> PRODUCT_SHIFT);
      prod_sin_drop_r <= SUM_W'(full_sin_drop >> PRODUCT_SHIFT);
      prod_sin_sin_r <= SUM_W'(full_sin_sin >> PRODUCT_SHIFT);
      prod_cos_sin_r <= SUM_W'(full_cos_sin >> PRODUCT_SHIFT);
      prod_fix_r <= part_fix_r;
      prod_octant_r <= part_octant_r;
    end

    // cos(A + b) = cos A - cos A (1 - cos b) - sin A sin b and likewise for sin. Truncation
    // can lose one LSB, and the fix bits put it back, so every entry equals the rounded
    // value of the full table.
    assign cos_sum = base_cos_r - prod_cos_drop_r - prod_sin_sin_r +
        SUM_W'({prod_fix_r[0], TWIDDLE_GUARD_W'(0)});
    assign sin_sum = base_sin_r - prod_sin_drop_r + prod_cos_sin_r +
        SUM_W'({prod_fix_r[1], TWIDDLE_GUARD_W'(0)});
    assign pair = {
      sin_sum[TWIDDLE_GUARD_W+:TWIDDLE_SIN_W], cos_sum[TWIDDLE_GUARD_W+:TWIDDLE_COS_W]
    };

    always_ff @(posedge i_clk) begin
      pair_r <= pair;
      pair_octant_r <= prod_octant_r;
    end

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
