// Terms of one estimate in one discriminator window: the weight w(f/F), then w G, w x G and
// the weight moments w, w x and w x^2. A job gives its frequency four cycles ahead of its
// estimate, and its terms leave two cycles after the estimate. An inactive estimate gives
// zero terms.
module jdb_align_term
  import jdb_pkg::*;
  import jdb_align_pkg::*;
#(
    // (1 - x^2)^2 when set, else 1 - x^2
    parameter bit SQUARE = 1'b1
) (
    input  logic                     i_clk,
    // Only the assertions read the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  freq_t                    i_f,
    input  logic         [LOG_W-1:0] i_log_half,
    input  logic                     i_active,
    input  g_t                       i_g_re,
    input  g_t                       i_g_im,
    output align_terms_t             o_terms
);

  localparam int SQ_W = 2 * IDX_W;
  localparam int PROD_W = WEIGHT_W + G_W + 1;
  localparam logic signed [PROD_W-1:0] TERM_ROUND = PROD_W'(1) <<< (WEIGHT_FRAC - 1);

  typedef logic signed [PROD_W-1:0] prod_t;

  // Job context ahead of the estimate
  freq_t [4:1] f_r;
  logic [LOG_W-1:0] log_r[4:1];

  // Weights
  logic [SQ_W-1:0] f_sq_r;
  weight_t base_r;
  weight_t weight_r;
  weight_t weight_4_r;
  wx_t wx_r;

  // Products and terms
  logic active_r;
  prod_t prod_a_re_r;
  prod_t prod_a_im_r;
  prod_t prod_b_re_r;
  prod_t prod_b_im_r;
  weight_t weight_5_r;
  wx_t wx_5_r;
  weight_t wx2_5_r;

  always_ff @(posedge i_clk) begin
    f_r <= {f_r[3:1], i_f};
    log_r[1] <= i_log_half;
    for (int i = 2; i <= 4; i++) begin
      log_r[i] <= log_r[i-1];
    end
  end

  // Weight of f
  always_ff @(posedge i_clk) begin
    f_sq_r <= SQ_W'(magnitude(i_f)) * SQ_W'(magnitude(i_f));
    base_r <= base_weight(f_sq_r, log_r[1]);
  end

  if (SQUARE) begin : g_square
    always_ff @(posedge i_clk) begin
      weight_r <= weight_t'(((2 * WEIGHT_W)'(base_r) * (2 * WEIGHT_W)'(base_r)
                             + (2 * WEIGHT_W)'(1 << (WEIGHT_FRAC - 1))) >> WEIGHT_FRAC);
    end
  end else begin : g_plain
    always_ff @(posedge i_clk) begin
      weight_r <= base_r;
    end
  end

  always_ff @(posedge i_clk) begin
    weight_4_r <= weight_r;
    wx_r <= scale_by_f(weight_r, f_r[3], log_r[3]);
  end

  // Terms w G and w x G, and the moments
  always_ff @(posedge i_clk) begin
    active_r <= i_active;
    prod_a_re_r <= prod_t'($signed({1'b0, weight_4_r})) * prod_t'(i_g_re);
    prod_a_im_r <= prod_t'($signed({1'b0, weight_4_r})) * prod_t'(i_g_im);
    prod_b_re_r <= prod_t'(wx_r) * prod_t'(i_g_re);
    prod_b_im_r <= prod_t'(wx_r) * prod_t'(i_g_im);
    weight_5_r <= weight_4_r;
    wx_5_r <= wx_r;
    wx2_5_r <= weight_t'(scale_by_f_signed(wx_r, f_r[4], log_r[4]));
  end

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      o_terms.a_re <= term_t'((prod_a_re_r + TERM_ROUND) >>> WEIGHT_FRAC);
      o_terms.a_im <= term_t'((prod_a_im_r + TERM_ROUND) >>> WEIGHT_FRAC);
      o_terms.b_re <= term_t'((prod_b_re_r + TERM_ROUND) >>> WEIGHT_FRAC);
      o_terms.b_im <= term_t'((prod_b_im_r + TERM_ROUND) >>> WEIGHT_FRAC);
      o_terms.s0   <= weight_5_r;
      o_terms.s1   <= wx_5_r;
      o_terms.s2   <= wx2_5_r;
    end else begin
      o_terms <= '0;
    end
  end

  function automatic logic [IDX_W-1:0] magnitude(input freq_t f);
    return f[F_W-1] ? IDX_W'(-f) : IDX_W'(f);
  endfunction

  // (F^2 - f^2) / F^2 in Q1.16, zero outside the window
  function automatic weight_t base_weight(input logic [SQ_W-1:0] f_sq,
                                          input logic [LOG_W-1:0] log_half);
    logic [SQ_W-1:0] half_sq;
    logic [SQ_W-1:0] room;
    half_sq = SQ_W'(1) << (2 * log_half);
    room = half_sq - f_sq;
    if (f_sq >= half_sq) begin
      return '0;
    end else if (2 * log_half >= WEIGHT_FRAC) begin
      return weight_t'(room >> (2 * log_half - WEIGHT_FRAC));
    end
    return weight_t'(room << (WEIGHT_FRAC - 2 * log_half));
  endfunction

  // w f / F and wx f / F, rounded down
  function automatic wx_t scale_by_f(input weight_t weight, input freq_t f,
                                     input logic [LOG_W-1:0] log_half);
    logic signed [WEIGHT_W+F_W:0] product;
    product = (WEIGHT_W + F_W + 1)'($signed({1'b0, weight})) * (WEIGHT_W + F_W + 1)'(f);
    return wx_t'(product >>> log_half);
  endfunction

  function automatic wx_t scale_by_f_signed(input wx_t wx, input freq_t f,
                                            input logic [LOG_W-1:0] log_half);
    logic signed [WX_W+F_W-1:0] product;
    product = (WX_W + F_W)'(wx) * (WX_W + F_W)'(f);
    return wx_t'(product >>> log_half);
  endfunction

`ifndef SYNTHESIS
  // Q1.16 weights never exceed one, so a product fits its width
  a_weight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) weight_r <= weight_t'(1 << WEIGHT_FRAC));
`endif

endmodule
