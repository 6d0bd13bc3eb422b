// Types and helpers of the shared FFT pipeline
package jdb_fft_pkg;

  import jdb_pkg::*;

  // Datapath widths
  localparam int FFT_DATA_W = 18;
  localparam int FFT_WIDE_W = FFT_DATA_W + 1;
  localparam int FFT_LOG2_BLOCK = 12;

  typedef logic [FFT_LOG2_BLOCK-1:0] block_pos_t;

  // Stage output sample with its saturation history
  typedef struct packed {
    logic  sat;
    iq18_t value;
  } fft_sample_t;

  // Butterfly result, one bit wider than the datapath
  typedef struct packed {
    logic sat;
    logic signed [FFT_WIDE_W-1:0] im;
    logic signed [FFT_WIDE_W-1:0] re;
  } fft_wide_t;

  // Block entering stage 0
  typedef struct packed {
    logic valid;
    fft_mode_e mode;
    logic second;
    logic [SCALE_W-1:0] scale;
  } fft_in_block_t;

  // Block leaving stage 0 and every later stage, odd marks the odd bins of an 8K frame
  typedef struct packed {
    logic valid;
    fft_mode_e mode;
    logic odd;
    logic [SCALE_W-1:0] scale;
  } fft_block_t;

  // Rounded and saturated component, with its overflow flag
  typedef struct packed {
    logic ovf;
    logic signed [FFT_DATA_W-1:0] value;
  } fft_round_t;

  localparam int ROUND_W = FFT_WIDE_W + 1;
  localparam int ROUND_TOP_W = ROUND_W - FFT_DATA_W + 1;
  localparam logic signed [FFT_DATA_W-1:0] DATA_MAX = {1'b0, {(FFT_DATA_W - 1) {1'b1}}};
  localparam logic signed [FFT_DATA_W-1:0] DATA_MIN = {1'b1, {(FFT_DATA_W - 1) {1'b0}}};

  // Halve with round-half-to-even when asked, then saturate to the datapath width
  function automatic fft_round_t round_sat(input logic signed [FFT_WIDE_W-1:0] value,
                                           input logic halve);
    logic signed [ROUND_W-1:0] scaled;
    logic [ROUND_TOP_W-1:0] top;
    fft_round_t result;
    if (halve) begin
      scaled = ROUND_W'(value >>> 1) + ROUND_W'(value[1] & value[0]);
    end else begin
      scaled = ROUND_W'(value);
    end
    top = scaled[ROUND_W-1:FFT_DATA_W-1];
    result.ovf = (top != '0) && (top != '1);
    if (result.ovf) begin
      result.value = scaled[ROUND_W-1] ? DATA_MIN : DATA_MAX;
    end else begin
      result.value = scaled[FFT_DATA_W-1:0];
    end
    return result;
  endfunction

  // Bit reversal of a block position
  function automatic block_pos_t bit_reverse(input block_pos_t pos);
    block_pos_t result;
    for (int i = 0; i < FFT_LOG2_BLOCK; i++) begin
      result[i] = pos[FFT_LOG2_BLOCK-1-i];
    end
    return result;
  endfunction

endpackage
