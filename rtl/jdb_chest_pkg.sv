// Estimator store entry, noise format and coefficient-set types
package jdb_chest_pkg;
  import jdb_pkg::*;

  // Store
  localparam int STORE_WORDS = N_MAX / 2;
  localparam int WORD_ADDR_W = IDX_W - 1;

  // Estimate component, |h|^2 of one estimate and the pilot gain g in Q1.15
  localparam int EST_W = $bits(iq18_t) / 2;
  localparam int EST_POWER_W = 2 * EST_W;
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 15;

  // Reciprocal mantissa in Q1.17
  localparam int RECIP_OUT_W = 18;
  localparam int RECIP_FRAC = RECIP_OUT_W - 1;

  // Averaging shifts and smoothing half-width as programmed
  localparam int SHIFT_SET_W = 4;
  localparam int HALF_W = 4;

  // 40 log10(2) in Q4.12: quarter decibels per unit of log2
  localparam logic [15:0] QDB_PER_LOG2 = 16'd49321;
  localparam int QDB_PER_LOG2_FRAC = 12;

  // Residual energy as mant << exp, zero while no residual has been seen
  localparam int NOISE_MANT_W = 12;
  localparam int NOISE_EXP_W = 4;
  localparam int NOISE_FIX_W = NOISE_MANT_W + (1 << NOISE_EXP_W) - 1;

  typedef struct packed {
    logic [NOISE_EXP_W-1:0]  exp;
    logic [NOISE_MANT_W-1:0] mant;
  } noise_t;

  // Pilot updates in the entry's running mean, less one, up to 7
  localparam int MEAN_COUNT_W = 3;

  typedef struct packed {
    noise_t                  noise;
    logic [MEAN_COUNT_W-1:0] count;
    sym_num_t                symbol;
    logic                    valid;
    iq18_t                   h;
  } est_entry_t;

  typedef est_entry_t [1:0] est_word_t;

  // Smoothing coefficients, signed Q3.15
  localparam int COEF_W = 18;
  localparam int COEF_FRAC = 15;
  localparam int NUM_TAPS = EST_TAPS_MAX;
  localparam int NUM_SETS = EST_HALF_MAX + 1;
  localparam int CENTRE_TAP = EST_HALF_MAX;
  localparam int DIST_W = $clog2(EST_HALF_MAX + 1);
  localparam int COEF_TABLE_EDGE_BASE = 32;
  localparam int COEF_TABLE_EDGE_STRIDE = 16;

  typedef logic signed [COEF_W-1:0] coef_t;

  typedef enum logic [2:0] {
    SET_NONE   = 3'd0,
    SET_BYPASS = 3'd1,
    SET_CENTRE = 3'd2,
    SET_LEFT   = 3'd3,
    SET_RIGHT  = 3'd4
  } set_kind_e;

  // Stages of the update pipeline at which validity and the new entry come out
  localparam int UPDATE_META_STAGE = 3;
  localparam int UPDATE_STAGES = 9;

  // Per-beat symbol context carried beside the update pipeline
  typedef struct packed {
    logic update_ok;
    logic skip;
    sym_num_t symbol;
    logic [GAIN_W-1:0] gain;
    logic [SHIFT_SET_W-1:0] avg_shift;
    logic [SHIFT_SET_W-1:0] noise_shift;
    logic [SYM_W-1:0] age_limit;
    logic [HALF_W-1:0] half;
    logic bank;
  } beat_ctx_t;

  // Window entry at the lead position, after the store update
  typedef struct packed {
    logic first;
    logic present;
    logic excluded;
    logic valid;
  } meta_t;

  typedef struct packed {
    meta_t meta;
    p2_beat_t beat;
    sc_info_t info;
    iq18_t h;
    noise_t noise;
  } lead_t;

  // Value of a noise word, widened to fixed point
  function automatic logic [NOISE_FIX_W-1:0] noise_value(input noise_t noise);
    return NOISE_FIX_W'(noise.mant) << noise.exp;
  endfunction

endpackage
