// Acquisition testbench: synthetic prefixed symbols with noise, roll-off and carrier offset
module tb_acq;
  import jdb_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam real LEVEL = 6000.0;
  localparam real NOISE = 600.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  iq16_t sample;
  chan_state_e state;
  live_cfg_t live;
  bank_cfg_t cfg;
  logic found;
  acq_result_t result;
  logic mismatch;

  jdb_acq u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid),
      .i_sample  (sample),
      .i_state   (state),
      .i_live    (live),
      .i_cfg     (cfg),
      .o_found   (found),
      .o_result  (result),
      .o_mismatch(mismatch)
  );

  always #1 clk = ~clk;

  // Symbol source
  real body_re[N_MAX];
  real body_im[N_MAX];
  int sym_n;
  int sym_l;
  int sym_roll;
  int sym_pos;
  real cfo;
  longint unsigned sent;
  int failures = 0;

  function automatic real gauss();
    real acc = 0.0;
    for (int i = 0; i < 12; i++) begin
      acc += real'($urandom_range(0, 65535)) / 65536.0;
    end
    return acc - 6.0;
  endfunction

  function automatic logic signed [15:0] clip(input real value);
    if (value > 32767.0) return 16'sd32767;
    if (value < -32767.0) return -16'sd32767;
    return 16'($rtoi(value));
  endfunction

  task automatic new_symbol();
    for (int i = 0; i < sym_n; i++) begin
      body_re[i] = LEVEL * gauss() / 1.414;
      body_im[i] = LEVEL * gauss() / 1.414;
    end
    sym_pos = 0;
  endtask

  // Prefix samples inside the roll-off are tapered in and overlap the previous symbol's tail
  task automatic next_sample(output iq16_t value);
    real re;
    real im;
    real phase;
    int  idx;
    if (sym_pos == sym_n + sym_l) begin
      new_symbol();
    end
    if (sym_pos < sym_l) begin
      idx = sym_n - sym_l + sym_pos;
    end else begin
      idx = sym_pos - sym_l;
    end
    if (sym_pos < sym_roll) begin
      phase = 0.5 - 0.5 * $cos(PI * (real'(sym_pos) + 0.5) / real'(sym_roll));
      re = phase * body_re[idx] + (1.0 - phase) * LEVEL * gauss() / 1.414;
      im = phase * body_im[idx] + (1.0 - phase) * LEVEL * gauss() / 1.414;
    end else begin
      re = body_re[idx];
      im = body_im[idx];
    end
    phase = 2.0 * PI * cfo * real'(sent) / real'(sym_n);
    value.re = clip(re * $cos(phase) - im * $sin(phase) + NOISE * gauss());
    value.im = clip(re * $sin(phase) + im * $cos(phase) + NOISE * gauss());
    sym_pos++;
  endtask

  task automatic run_case(input fft_mode_e mode, input int prefix, input int rolloff,
                          input real offset, input logic blind, input int start,
                          input int threshold = 32768, input int confirm = 1, input int budget = 5);
    iq16_t value;
    int period;
    int limit;
    int first_sym;
    longint unsigned found_at;
    int phase_err;
    int expect_angle;
    int boundary_err;
    int early_limit;
    logic ok;

    sym_n = (mode == FFT_8K) ? N_MAX : N_MIN;
    sym_l = prefix;
    sym_roll = rolloff;
    cfo = offset;
    period = sym_n + sym_l;
    limit = (budget + 2) * period;
    // A late boundary puts the window into the next symbol, an early one only deeper into
    // the prefix, so early is allowed up to a quarter of the clean prefix
    early_limit = 2 + ((prefix > rolloff + 32) ? (prefix - rolloff) / 4 : 8);
    new_symbol();
    sym_pos = start;
    first_sym = period - start;

    live = '0;
    live.blind = blind;
    live.cand_count = 4'd5;
    live.cand_prefix[0] = 11'd192;
    live.cand_prefix[1] = 11'd256;
    live.cand_prefix[2] = 11'd512;
    live.cand_prefix[3] = 11'd768;
    live.cand_prefix[4] = 11'd1024;
    live.acq_threshold = 16'(threshold);
    live.acq_confirm = 4'(confirm);
    cfg = '0;
    cfg.mode = blind ? FFT_4K : mode;
    cfg.prefix = blind ? 11'd192 : 11'(prefix);
    cfg.rolloff = 11'(rolloff);
    state = CH_SEARCH;

    rst_n = 1'b0;
    valid = 1'b0;
    sent = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    found_at = 0;
    while (sent < longint'(limit) && found_at == 0) begin
      @(posedge clk);
      // About one sample every two cycles, with some back-to-back pairs
      if (!valid || ($urandom_range(0, 15) == 0)) begin
        next_sample(value);
        sample <= value;
        valid  <= 1'b1;
        sent++;
      end else begin
        valid <= 1'b0;
      end
      if (found) begin
        found_at = sent;
      end
    end

    ok = (found_at != 0);
    if (ok) begin
      boundary_err = int'((longint'(result.boundary) - longint'(first_sym)) % longint'(period));
      if (boundary_err > period / 2) boundary_err -= period;
      if (boundary_err < -period / 2) boundary_err += period;
      expect_angle = $rtoi(offset * 65536.0);
      phase_err = int'($signed(result.cfo_angle)) - expect_angle;
      ok = (result.mode == mode) && (result.prefix == 11'(prefix))
          && (boundary_err >= -early_limit) && (boundary_err <= 4)
          && (phase_err >= -400) && (phase_err <= 400)
          && (found_at <= longint'(budget * period))
          && (mismatch == ((result.mode != cfg.mode) || (result.prefix != cfg.prefix)));
      $display(
          "%s mode=%0d L=%0d roll=%0d cfo=%0.3f blind=%0d start=%0d confirm=%0d: found after %0.2f symbols, mode=%0d L=%0d boundary err=%0d angle err=%0d (of %0d) metric=%0d mismatch=%0d",
          ok ? "PASS" : "FAIL", mode, prefix, rolloff, offset, blind, start, confirm,
          real'(found_at) / real'(period), result.mode, result.prefix, boundary_err, phase_err,
          expect_angle, result.metric, mismatch);
    end else begin
      $display(
          "FAIL mode=%0d L=%0d roll=%0d blind=%0d start=%0d confirm=%0d: nothing found in %0d samples",
          mode, prefix, rolloff, blind, start, confirm, limit);
    end
    if (!ok) failures++;
  endtask

  initial begin
    state  = CH_SEARCH;
    sample = '0;
    run_case(FFT_4K, 192, 0, 0.10, 1'b1, 100);
    run_case(FFT_8K, 1024, 128, -0.30, 1'b1, 3000);
    run_case(FFT_4K, 512, 64, 0.45, 1'b1, 4000);
    run_case(FFT_8K, 192, 192, -0.05, 1'b1, 50);
    run_case(FFT_4K, 256, 0, 0.20, 1'b0, 1000);
    run_case(FFT_8K, 768, 256, 0.0, 1'b1, 7000);

    // Start phase across a whole symbol at the register reset values (threshold 0.25, three
    // confirmations), with the first and last prefix samples and the first body sample.
    // These get six symbols. A prefix that starts at the reset cannot be timed before the lag
    // line is full, and two runs plus two refine peaks then end just past five symbols.
    run_case(FFT_4K, 192, 64, 0.30, 1'b1, 0, 16384, 3, 6);
    run_case(FFT_4K, 192, 64, 0.30, 1'b1, 1, 16384, 3, 6);
    run_case(FFT_4K, 192, 64, 0.30, 1'b1, 28, 16384, 3, 6);
    run_case(FFT_4K, 192, 64, 0.30, 1'b1, 191, 16384, 3, 6);
    run_case(FFT_4K, 192, 64, 0.30, 1'b1, 192, 16384, 3, 6);
    for (int start = 67; start < 4288; start += 67) begin
      run_case(FFT_4K, 192, 64, 0.30, 1'b1, start, 16384, 3, 6);
    end

    // Roll-off equal to the prefix during the blind search
    for (int start = 0; start < 4288; start += 536) begin
      run_case(FFT_4K, 192, 192, 0.30, 1'b1, start, 16384, 3, 6);
    end
    run_case(FFT_4K, 192, 192, 0.30, 1'b1, 2242, 16384, 3, 6);
    run_case(FFT_8K, 192, 192, -0.20, 1'b1, 5000, 16384, 3, 6);

    // Search time at the 1,024 prefix
    for (int start = 0; start < 5120; start += 640) begin
      run_case(FFT_4K, 1024, 128, 0.30, 1'b1, start, 16384, 3, 6);
    end
    run_case(FFT_4K, 1024, 128, 0.30, 1'b1, 2461, 16384, 3, 6);
    run_case(FFT_8K, 1024, 128, -0.30, 1'b1, 9000, 16384, 3, 6);
    if (failures == 0) begin
      $display("tb_acq: PASS");
      $finish;
    end else begin
      $display("tb_acq: FAIL (%0d cases)", failures);
      $fatal(1);
    end
  end

endmodule
