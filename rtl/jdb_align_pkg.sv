// Types and window constants of the fine-timing discriminator
package jdb_align_pkg;
  import jdb_pkg::*;

  // Four nested windows centred on the band centre, each with its own sums
  localparam int WINDOW_W = 2;

  // Sums of weighted estimates and of Q1.16 weights
  localparam int ACC_W = 33;
  localparam int MOMENT_W = 31;

  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [MOMENT_W-1:0] moment_t;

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
  function automatic logic [3:0] window_shift(input window_t window);
    case (window)
      2'd0: return 4'd7;
      2'd1: return 4'd5;
      2'd2: return 4'd3;
      default: return 4'd1;
    endcase
  endfunction

  // log2 of the half-width in subcarriers
  function automatic logic [3:0] window_log(input window_t window, input fft_mode_e mode);
    logic [3:0] log_n;
    log_n = (mode == FFT_8K) ? 4'd13 : 4'd12;
    return log_n - window_shift(window);
  endfunction

endpackage
