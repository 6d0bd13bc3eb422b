// Loop word and saturating arithmetic of the carrier, timing and alignment units
package jdb_loop_pkg;

  localparam int LOOP_WORD_W = 32;
  localparam int LOOP_PROD_W = 2 * LOOP_WORD_W;

  typedef logic signed [LOOP_WORD_W-1:0] loop_word_t;
  typedef logic signed [LOOP_PROD_W-1:0] loop_prod_t;

  localparam loop_word_t LOOP_WORD_MAX = {1'b0, {(LOOP_WORD_W - 1) {1'b1}}};
  localparam loop_word_t LOOP_WORD_MIN = {1'b1, {(LOOP_WORD_W - 1) {1'b0}}};

  // Alignment steps kept after they land, also the length of the loop's in-flight scan
  localparam int ALIGN_DEPTH = 8;
  localparam int ALIGN_PTR_W = $clog2(ALIGN_DEPTH);

  // Fractional bits of the timing error words (Q8.24, wrapping at 128 samples), of the
  // fitted delay and its prediction (Q13.19, wrapping at 8,192 samples) and of the
  // alignment offsets, steps and totals (Q12.20)
  localparam int FIT_FRAC = 24;
  localparam int DELAY_FRAC = 19;
  localparam int ALIGN_FRAC = 20;

  // Symbol length N + L in output samples and its reciprocal 2^32 / (N + L)
  localparam int LENGTH_W = 14;
  localparam int RECIP_W = 21;

  // A single resampler adjustment of at most 0.875 sample (1.75 input samples) keeps the
  // step plus adjustment inside 0 to 4 input samples at any clock offset we track
  localparam loop_word_t PIECE_MAX = 32'sh00E0_0000;

  // Whole input samples of a resampler skip, enough for an alignment step of 2,047 samples
  localparam int SKIP_W = 13;
  typedef logic signed [SKIP_W-1:0] skip_t;

  // Symbols from a fit to the window end its correction lands on, at most 3
  localparam int LEAD_W = 2;

  // Saturate a product after its fixed-point shift
  function automatic loop_word_t sat_shift(input loop_prod_t value, input int shift);
    loop_prod_t shifted;
    shifted = value >>> shift;
    if (shifted > loop_prod_t'(LOOP_WORD_MAX)) begin
      return LOOP_WORD_MAX;
    end else if (shifted < loop_prod_t'(LOOP_WORD_MIN)) begin
      return LOOP_WORD_MIN;
    end
    return shifted[LOOP_WORD_W-1:0];
  endfunction

  // Saturating difference and sum
  function automatic loop_word_t sat_sub(input loop_word_t a, input loop_word_t b);
    logic signed [LOOP_WORD_W:0] diff;
    diff = {a[LOOP_WORD_W-1], a} - {b[LOOP_WORD_W-1], b};
    if (diff[LOOP_WORD_W] != diff[LOOP_WORD_W-1]) begin
      return diff[LOOP_WORD_W] ? LOOP_WORD_MIN : LOOP_WORD_MAX;
    end
    return diff[LOOP_WORD_W-1:0];
  endfunction

  function automatic loop_word_t sat_add(input loop_word_t a, input loop_word_t b);
    logic signed [LOOP_WORD_W:0] sum;
    sum = {a[LOOP_WORD_W-1], a} + {b[LOOP_WORD_W-1], b};
    if (sum[LOOP_WORD_W] != sum[LOOP_WORD_W-1]) begin
      return sum[LOOP_WORD_W] ? LOOP_WORD_MIN : LOOP_WORD_MAX;
    end
    return sum[LOOP_WORD_W-1:0];
  endfunction

  // Alignment word as a timing error word, modulo 128 samples
  function automatic loop_word_t to_fit(input loop_word_t value);
    return value <<< (FIT_FRAC - ALIGN_FRAC);
  endfunction

  // Limit to one resampler adjustment
  function automatic loop_word_t clamp_piece(input loop_word_t value);
    if (value > PIECE_MAX) begin
      return PIECE_MAX;
    end else if (value < -PIECE_MAX) begin
      return -PIECE_MAX;
    end
    return value;
  endfunction

endpackage
