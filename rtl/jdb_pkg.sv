// Shared types and constants of the receiver
package jdb_pkg;

  // Sizes
  localparam int N_MAX = 8192;
  localparam int N_MIN = 4096;
  localparam int IDX_W = 13;
  localparam int PREFIX_W = 11;
  localparam int SYM_W = 16;
  localparam int EPOCH_W = 4;
  localparam int GEN_W = 4;
  localparam int SCALE_W = 13;
  localparam int COUNT_W = 24;
  localparam int CP_MAX = 128;
  localparam int CP_PTR_W = 8;
  localparam int CAND_MAX = 8;
  localparam int EST_HALF_MAX = 8;
  localparam int EST_TAPS_MAX = 2 * EST_HALF_MAX + 1;
  localparam int INT_SEARCH = 8;
  localparam int INT_OFFSET_W = $clog2(INT_SEARCH + 1) + 1;

  // Latencies and sizes shared between units
  localparam int INBUF_RD_LATENCY = 3;
  localparam int P1_RD_LATENCY = 3;
  localparam int P2_RD_LATENCY = 3;
  localparam int COEF_RD_LATENCY = 2;
  localparam int FFT_BLOCK = 4096;
  localparam int P2_PIPE_MAX = 64;
  localparam int P2_SETUP_CYCLES = 128;
  localparam int OUT_FIFO_DEPTH = 128;

  // Map tables: one exclusion bit per 8K subcarrier in 32-bit words, coefficients alongside
  localparam int MAP_WORD_W = 32;
  localparam int MAP_WORDS = N_MAX / MAP_WORD_W;
  localparam int MAP_ADDR_W = $clog2(MAP_WORDS);
  localparam int TBUS_ADDR_W = 16;

  // Register data word
  localparam int REG_WORD_W = 32;

  // Sample and bin types
  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } iq16_t;

  typedef struct packed {
    logic signed [17:0] im;
    logic signed [17:0] re;
  } iq18_t;

  typedef logic [IDX_W-1:0] sc_index_t;
  typedef logic [SYM_W-1:0] sym_num_t;
  typedef logic [COUNT_W-1:0] sample_count_t;

  // Angles: a full turn is 2^32 (accumulators) or 2^16 (rotator inputs)
  typedef logic signed [31:0] turn32_t;
  typedef logic signed [15:0] turn16_t;

  // Signed delay and alignment words
  localparam int DELAY_W = 32;

  // Resampler step and phase words (Q2.30)
  localparam int RES_WORD_W = 32;

  typedef enum logic {
    FFT_4K = 1'b0,
    FFT_8K = 1'b1
  } fft_mode_e;

  // Output type tag, as seen on the stream
  typedef enum logic [1:0] {
    SC_DATA = 2'd0,
    SC_PLC  = 2'd1,
    SC_CP   = 2'd2,
    SC_SP   = 2'd3
  } sc_type_e;

  typedef enum logic [2:0] {
    CH_SEARCH = 3'd0,
    CH_COARSE = 3'd1,
    CH_PILOT_LOCK = 3'd2,
    CH_FILL = 3'd3,
    CH_TRACK = 3'd4
  } chan_state_e;

  // Frame tag, set by the window and carried beside the FFT
  typedef struct packed {
    logic channel;
    logic [EPOCH_W-1:0] epoch;
    sym_num_t symbol;
    fft_mode_e mode;
    logic [SCALE_W-1:0] scale;
    logic cfg_bank;
    logic [PREFIX_W-1:0] backoff;
    logic [GEN_W-1:0] nco_gen;
    logic cut;
  } frame_tag_t;

  // Pilot LFSR: Fibonacci, taps in poly bit i for x^(i+1)
  localparam int PILOT_LFSR_W = 16;
  localparam int PILOT_LFSR_LEN_W = $clog2(PILOT_LFSR_W + 1);

  typedef struct packed {
    logic [PILOT_LFSR_W-1:0] poly;
    logic [PILOT_LFSR_W-1:0] seed;
    logic [PILOT_LFSR_LEN_W-1:0] length;
  } lfsr_cfg_t;

  // Scattered-pilot spacing, offset, period and phase
  localparam int SP_POS_W = 9;

  // Scalar part of one table bank
  typedef struct packed {
    fft_mode_e mode;
    logic [PREFIX_W-1:0] prefix;
    logic [PREFIX_W-1:0] rolloff;
    logic [PREFIX_W-1:0] backoff;
    logic [SCALE_W-1:0] scale;
    logic [CP_PTR_W-1:0] cp_count;
    logic [SP_POS_W-1:0] sp_spacing;
    logic [7:0] sp_shift;
    logic [SP_POS_W-1:0] sp_offset;
    logic [SP_POS_W-1:0] sp_period;
    logic [15:0] pilot_gain;
    logic [IDX_W-1:0] plc_start;
    logic [7:0] plc_width;
    lfsr_cfg_t cp_lfsr;
    lfsr_cfg_t sp_lfsr;
    logic [3:0] est_half;
    logic [3:0] est_avg_acq;
    logic [3:0] est_avg_track;
    logic [3:0] est_noise_avg;
    logic [SYM_W-1:0] est_age_limit;
  } bank_cfg_t;

  // Live per-channel settings, used as written
  typedef struct packed {
    logic enable;
    logic blind;
    logic [3:0] cand_count;
    logic [CAND_MAX-1:0][PREFIX_W-1:0] cand_prefix;
    logic [15:0] acq_threshold;
    logic [3:0] acq_confirm;
    logic [15:0] car_kp_acq;
    logic [15:0] car_ki_acq;
    logic [15:0] car_kp_track;
    logic [15:0] car_ki_track;
    logic [15:0] tim_kp_acq;
    logic [15:0] tim_ki_acq;
    logic [15:0] tim_kp_track;
    logic [15:0] tim_ki_track;
    logic [7:0] gear_count;
    logic couple;
    logic signed [31:0] couple_ratio;
    logic [15:0] lock_threshold;
    logic [3:0] lock_confirm;
    logic [15:0] fit_threshold;
    logic [3:0] loss_count;
    logic [7:0] max_corrections;
  } live_cfg_t;

  // Commit request and state, per channel
  typedef struct packed {
    logic commit;
    logic cancel;
    sym_num_t symbol;
  } commit_req_t;

  typedef struct packed {
    logic pending;
    logic applied;
    logic late;
    logic shadow_locked;
    logic active_bank;
  } commit_status_t;

  // Table bus from the registers to one channel's map
  typedef struct packed {
    logic valid;
    logic write;
    logic [TBUS_ADDR_W-1:0] addr;
    logic [REG_WORD_W-1:0] wdata;
  } tbus_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [REG_WORD_W-1:0] rdata;
  } tbus_rsp_t;

  // Per-symbol result of the continuous-pilot fit (pass 1). The phases are turns x 2^32,
  // the delays signed Q13.19 samples that wrap modulo 8,192 samples.
  typedef struct packed {
    logic valid;
    logic ok;
    sym_num_t symbol;
    turn32_t phase_delta;
    logic signed [DELAY_W-1:0] delay_delta;
    turn32_t phase;
    logic signed [DELAY_W-1:0] delay;
    logic [15:0] quality;
  } fit_t;

  // Pass-2 beat after the bank read
  typedef struct packed {
    logic valid;
    logic pad;
    logic first;
    logic last;
    sc_index_t index;
    iq18_t bin;
  } p2_beat_t;

  // Subcarrier class from the map, aligned with the pass-2 beat
  typedef struct packed {
    logic excluded;
    logic is_cp;
    logic is_sp;
    logic is_plc;
    logic cp_ref;
    logic sp_ref;
  } sc_info_t;

  // Equalized subcarrier before the output FIFO
  typedef struct packed {
    logic last;
    sym_num_t symbol;
    sc_type_e kind;
    sc_index_t index;
    logic [7:0] reliability;
    iq16_t value;
  } eq_beat_t;

  // Acquisition result
  typedef struct packed {
    fft_mode_e mode;
    logic [PREFIX_W-1:0] prefix;
    sample_count_t boundary;
    turn16_t cfo_angle;
    logic [15:0] metric;
  } acq_result_t;

  // Per-channel events, one-cycle pulses
  typedef struct packed {
    logic lock;
    logic loss_of_lock;
    logic window_drop;
    logic frame_cut;
    logic bank_collision;
    logic fft_saturation;
    logic late_commit;
    logic mode_mismatch;
    logic symbol_out;
    logic int_correction;
    logic acq_found;
    // MER of an output symbol is on the status in this cycle
    logic mer_ready;
  } chan_events_t;

  // Per-channel status, read through the registers
  typedef struct packed {
    chan_state_e state;
    logic [EPOCH_W-1:0] epoch;
    acq_result_t acq;
    logic signed [INT_OFFSET_W-1:0] int_offset;
    logic [SP_POS_W-1:0] sp_phase;
    turn32_t nco_freq;
    logic [RES_WORD_W-1:0] resampler_step;
    logic [15:0] mer;
    turn32_t fit_phase;
    logic signed [DELAY_W-1:0] fit_delay;
    logic signed [DELAY_W-1:0] window_align;
    commit_status_t commit;
  } chan_status_t;

  // Subcarrier index of FFT bin b: (b + N/2) mod N
  function automatic sc_index_t bin_to_index(input sc_index_t bin, input fft_mode_e mode);
    sc_index_t half;
    sc_index_t mask;
    half = (mode == FFT_8K) ? sc_index_t'(N_MAX / 2) : sc_index_t'(N_MIN / 2);
    mask = (mode == FFT_8K) ? sc_index_t'(N_MAX - 1) : sc_index_t'(N_MIN - 1);
    return (bin + half) & mask;
  endfunction

  // True when symbol number a is at or after b, within half the range
  function automatic logic sym_reached(input sym_num_t a, input sym_num_t b);
    sym_num_t diff;
    diff = a - b;
    return ~diff[SYM_W-1];
  endfunction

  // Position of the highest set bit, zero for a zero value
  localparam int LEAD_VALUE_W = 64;
  localparam int LEAD_POS_W = $clog2(LEAD_VALUE_W);

  function automatic logic [LEAD_POS_W-1:0] leading_one(input logic [LEAD_VALUE_W-1:0] value);
    logic [LEAD_POS_W-1:0] lead;
    lead = '0;
    for (int b = 0; b < LEAD_VALUE_W; b++) begin
      if (value[b]) begin
        lead = LEAD_POS_W'(b);
      end
    end
    return lead;
  endfunction

endpackage
