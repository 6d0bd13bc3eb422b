// Types and window constants of the timing discriminator and its path search
package jdb_align_pkg;
  import jdb_pkg::*;

  // Four nested windows centred on the band centre, each with its own sums, from the
  // narrowest (coarse in time) to the whole band (fine)
  localparam int WINDOW_W = 2;
  localparam int WINDOWS = 1 << WINDOW_W;
  localparam int COARSE = 0;
  localparam int FINE = WINDOWS - 1;

  // log2 of a window's half-width and of its fraction of N
  localparam int LOG_W = 4;

  // Estimates after the rotation, Q1.16 weights and the rounded terms
  localparam int G_W = 19;
  localparam int F_W = IDX_W + 1;
  localparam int WEIGHT_W = 17;
  localparam int WEIGHT_FRAC = 16;
  localparam int WX_W = WEIGHT_W + 1;
  localparam int TERM_W = 20;

  // Sums of weighted estimates and of Q1.16 weights
  localparam int ACC_W = 33;
  localparam int MOMENT_W = 31;

  // Estimate power and count of the fine window, for the trust test
  localparam int ENERGY_W = 2 * (G_W - 1) + 2 + IDX_W;
  localparam int EST_COUNT_W = IDX_W + 1;
  localparam int POWER_MANT_W = 18;
  localparam int POWER_EXP_W = 8;

  // A trusted path holds at least TRUST_NUM / 2^TRUST_LOG of the estimate power
  localparam int TRUST_NUM = 9;
  localparam int TRUST_LOG = 4;

  // Leading-one positions and the right shift that brings one down to bit top
  localparam int LEAD_W = 6;

  function automatic logic [LEAD_W-1:0] fit_shift(input logic [LEAD_W-1:0] lead,
                                                  input logic [LEAD_W-1:0] top);
    return (lead > top) ? lead - top : '0;
  endfunction

  // Offsets in signed Q12.20 OFDM samples, window residuals in Q8.24
  localparam int OFFSET_W = 32;
  localparam int OFFSET_FRAC = 20;
  localparam int DELTA_FRAC = 24;

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Path search: runs of 64 points, one run every 512 subcarriers, against 64 candidate
  // delays 32 samples apart. A phase index counts 128 to a turn.
  localparam int SEARCH_POINTS = 64;
  localparam int SEARCH_POINT_W = $clog2(SEARCH_POINTS);
  localparam int SEARCH_RUN_LOG = 9;
  // A run qualifies with at least 32 counted points and no more than one in eight of the
  // points outside the exclusions missing, and it is open with at least 32 such points
  localparam int SEARCH_PRESENT_MIN = 32;
  localparam int SEARCH_MISSING_LOG = 3;
  // A run of a sparse store, one scattered-pilot phase in eight or more, is added with at least
  // 8 points that hold an estimate. A symbol without enough full runs then only looks for its
  // peak among the first N/256 candidates, within +-N/16 samples, because the images of a path
  // repeat every N/8 samples.
  localparam int SEARCH_SPARSE_MIN = 8;
  localparam int SEARCH_NEAR_LOG = 8;
  localparam int SEARCH_LANES = 8;
  localparam int SEARCH_LANE_W = $clog2(SEARCH_LANES);
  localparam int SEARCH_REPLAYS = 8;
  localparam int SEARCH_REPLAY_W = $clog2(SEARCH_REPLAYS);
  localparam int SEARCH_CANDIDATES = SEARCH_LANES * SEARCH_REPLAYS;
  localparam int SEARCH_CAND_W = $clog2(SEARCH_CANDIDATES);
  localparam int SEARCH_SPACING_LOG = 5;
  localparam int SEARCH_TURN_W = 7;
  localparam int SEARCH_EPS_W = 12;
  // A peak is decisive at twice the mean power of the 64 candidates
  localparam int SEARCH_DECISIVE_LOG = 5;

  typedef logic signed [SEARCH_EPS_W-1:0] search_eps_t;

  // Candidates in order of distance from zero, n = 0, 1, 2, 3, 4, ... for 0, -1, +1, -2, +2,
  // ..., so that the first of two equal powers is the one nearer zero
  function automatic search_eps_t candidate_step(input logic [SEARCH_CAND_W-1:0] n);
    search_eps_t half;
    half = search_eps_t'(n[SEARCH_CAND_W-1:1]);
    return n[0] ? -(half + 1'b1) : half;
  endfunction

  typedef logic [WINDOW_W-1:0] window_t;

  // Stage as reported, both middle windows as mid
  typedef enum logic [1:0] {
    STAGE_COARSE = 2'd0,
    STAGE_MID    = 2'd1,
    STAGE_FINE   = 2'd2
  } stage_e;
  typedef logic signed [F_W-1:0] freq_t;
  typedef logic signed [G_W-1:0] g_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [WX_W-1:0] wx_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [MOMENT_W-1:0] moment_t;

  // Contribution of one estimate to one window
  typedef struct packed {
    term_t a_re;
    term_t a_im;
    term_t b_re;
    term_t b_im;
    weight_t s0;
    wx_t s1;
    weight_t s2;
  } align_terms_t;

  typedef struct packed {
    acc_t a_re;
    acc_t a_im;
    acc_t b_re;
    acc_t b_im;
    moment_t s0;
    moment_t s1;
    moment_t s2;
  } align_sums_t;

  // Half-width of each window as N >> shift: N/128, N/32, N/8 and the whole band
  function automatic logic [LOG_W-1:0] window_shift(input window_t window);
    case (window)
      window_t'(0): return LOG_W'(7);
      window_t'(1): return LOG_W'(5);
      window_t'(2): return LOG_W'(3);
      default: return LOG_W'(1);
    endcase
  endfunction

  // log2 of the half-width in subcarriers
  function automatic logic [LOG_W-1:0] window_log(input window_t window, input fft_mode_e mode);
    logic [LOG_W-1:0] log_n;
    log_n = (mode == FFT_8K) ? LOG_W'($clog2(N_MAX)) : LOG_W'($clog2(N_MIN));
    return log_n - window_shift(window);
  endfunction

  // Inside the window, where the weight is above zero
  function automatic logic in_window(input freq_t f, input window_t window, input fft_mode_e mode);
    logic [F_W-1:0] size;
    size = F_W'(1) << window_log(window, mode);
    return (f[F_W-1] ? F_W'(-f) : F_W'(f)) < size;
  endfunction

endpackage
