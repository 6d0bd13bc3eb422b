// Prefix autocorrelation at lags 4,096 and 8,192 over a moving window of W samples. We round
// samples to 12 bits and keep them in pairs in two cascaded 4,096-sample delay lines, each a
// single-port RAM read and rewritten once per pair. The lag products and the energies of the
// newest and the selected lag's delayed sample are summed over the window, and the product
// leaving the window is read back from a product line in RAM. The sums leave with their
// scale, ceil(log2 W), so the metric can keep the same bits for every window.
module jdb_acq_corr
  import jdb_pkg::*;
#(
    parameter int X_W = 12,
    parameter int PROD_W = 16,
    parameter int SUM_W = 26,
    parameter int WIN_MAX = 1024,
    localparam int SUM_SCALE_W = $clog2($clog2(WIN_MAX) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_restart,
    input logic [PREFIX_W-1:0] i_window,
    input fft_mode_e i_lag,
    input logic i_valid,
    input iq16_t i_sample,
    input sample_count_t i_count,
    output logic o_valid,
    output sample_count_t o_count,
    output logic o_full4,
    output logic o_full8,
    output logic o_live4,
    output logic o_live8,
    output logic signed [SUM_W-1:0] o_p4_re,
    output logic signed [SUM_W-1:0] o_p4_im,
    output logic signed [SUM_W-1:0] o_p8_re,
    output logic signed [SUM_W-1:0] o_p8_im,
    output logic [SUM_W-1:0] o_energy,
    output logic [SUM_W-1:0] o_energy_old,
    output logic [SUM_SCALE_W-1:0] o_scale
);

  localparam int IN_W = 16;
  localparam int LAG_SHORT = N_MIN;
  localparam int LAG_LONG = N_MAX;
  localparam int PAIR_W = 4 * X_W;
  localparam int LINE_DEPTH = LAG_SHORT / 2;
  localparam int LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int PROD_DEPTH = WIN_MAX / 2;
  localparam int PROD_ADDR_W = $clog2(PROD_DEPTH);
  localparam int TERMS = 6;
  localparam int TERMS_W = TERMS * PROD_W;
  localparam int MUL_W = 2 * X_W;
  localparam int DROP = MUL_W - PROD_W;
  localparam int DROP_IN = IN_W - X_W;
  localparam int DIFF_W = PROD_W + 1;
  localparam int FILL_W = PREFIX_W + 1;
  localparam int RUN_W = IDX_W + 1;
  localparam logic signed [X_W-1:0] X_MAX = X_W'((1 << (X_W - 1)) - 1);

  typedef struct packed {
    logic signed [X_W-1:0] im;
    logic signed [X_W-1:0] re;
  } iq_x_t;

  // Product terms in RAM order: delayed energy, energy, long lag, short lag
  typedef struct packed {
    logic [PROD_W-1:0] energy_old;
    logic [PROD_W-1:0] energy;
    logic signed [PROD_W-1:0] p8_im;
    logic signed [PROD_W-1:0] p8_re;
    logic signed [PROD_W-1:0] p4_im;
    logic signed [PROD_W-1:0] p4_re;
  } terms_t;

  // Input rounding and pairing
  logic in_valid_r;
  iq_x_t in_x_r;
  sample_count_t in_count_r;
  logic pair_high_r;
  iq_x_t even_x_r;
  sample_count_t even_count_r;
  logic pair_done;
  logic [LINE_ADDR_W-1:0] pair_idx_r;

  // Delay lines
  logic line_wr_r;
  logic [1:0][PAIR_W/2-1:0] pair_x_r;
  sample_count_t [1:0] pair_count_r;
  logic [PAIR_W/2-1:0] short_rdata[2];
  logic [PAIR_W/2-1:0] long_rdata[2];
  logic line_en;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [PAIR_W-1:0] short_rword;
  logic [PAIR_W-1:0] long_rword;

  // Product line
  logic prod_rd;
  logic prod_wr;
  logic [PROD_ADDR_W-1:0] prod_rd_addr;
  logic [PROD_ADDR_W-1:0] prod_wr_addr_r;
  logic [2*TERMS_W-1:0] prod_rword;
  logic [2*TERMS_W-1:0] prod_wword_r;
  logic prod_pend_r;
  terms_t prod_low_r;
  logic prod_high_r;

  // Lane operands, one pair at a time
  logic lane_load_r;
  logic lane_high_r;
  iq_x_t [1:0] lane_x_r;
  iq_x_t [1:0] lane_x4_r;
  iq_x_t [1:0] lane_x8_r;
  terms_t [1:0] lane_old_r;
  sample_count_t [1:0] lane_count_r;
  logic lane_valid;
  logic lane_sel;
  iq_x_t lane_x;
  iq_x_t lane_x4;
  iq_x_t lane_x8;
  iq_x_t lane_old;

  // Window control
  logic restart_pend_r;
  logic [FILL_W-1:0] fill_r;
  logic [RUN_W-1:0] run_r;
  logic [FILL_W-1:0] full4_r;
  logic [FILL_W-1:0] full8_r;
  logic [FILL_W-1:0] window;
  logic lag4_ok;
  logic lag8_ok;
  logic [SUM_SCALE_W-1:0] scale;

  // Multiply stage
  logic m1_valid_r;
  logic m1_clear_r;
  logic m1_sub_r;
  logic m1_lag4_r;
  logic m1_lag8_r;
  logic m1_lag_old_r;
  logic m1_full4_r;
  logic m1_full8_r;
  logic m1_live4_r;
  logic m1_live8_r;
  logic [SUM_SCALE_W-1:0] m1_scale_r;
  sample_count_t m1_count_r;
  terms_t m1_old_r;
  logic signed [MUL_W-1:0] m1_ac4_r;
  logic signed [MUL_W-1:0] m1_bd4_r;
  logic signed [MUL_W-1:0] m1_bc4_r;
  logic signed [MUL_W-1:0] m1_ad4_r;
  logic signed [MUL_W-1:0] m1_ac8_r;
  logic signed [MUL_W-1:0] m1_bd8_r;
  logic signed [MUL_W-1:0] m1_bc8_r;
  logic signed [MUL_W-1:0] m1_ad8_r;
  logic signed [MUL_W-1:0] m1_aa_r;
  logic signed [MUL_W-1:0] m1_bb_r;
  logic signed [MUL_W-1:0] m1_cc_r;
  logic signed [MUL_W-1:0] m1_dd_r;

  // Product stage
  logic m2_valid_r;
  logic m2_clear_r;
  logic m2_full4_r;
  logic m2_full8_r;
  logic m2_live4_r;
  logic m2_live8_r;
  logic [SUM_SCALE_W-1:0] m2_scale_r;
  sample_count_t m2_count_r;
  terms_t m2_old_r;
  terms_t m2_new_r;

  // Difference and sum stages
  logic d_valid_r;
  logic d_clear_r;
  logic d_full4_r;
  logic d_full8_r;
  logic d_live4_r;
  logic d_live8_r;
  logic [SUM_SCALE_W-1:0] d_scale_r;
  sample_count_t d_count_r;
  logic [TERMS-1:0][DIFF_W-1:0] d_diff_r;
  logic [TERMS-1:0][SUM_W-1:0] sum_r;

  // Rounding drops the low bits on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [X_W-1:0] round_x(input logic signed [IN_W-1:0] value);
    logic signed [IN_W:0] rounded;
    logic signed [IN_W-DROP_IN:0] shifted;
    rounded = (IN_W + 1)'(value) + (IN_W + 1)'(1 << (DROP_IN - 1));
    shifted = rounded[IN_W:DROP_IN];
    if (shifted > (IN_W + 1 - DROP_IN)'(X_MAX)) begin
      return X_MAX;
    end else if (shifted < -(IN_W + 1 - DROP_IN)'(X_MAX)) begin
      return -X_MAX;
    end else begin
      return X_W'(shifted);
    end
  endfunction

  function automatic logic signed [PROD_W-1:0] round_prod(input logic signed [MUL_W:0] value);
    logic signed [MUL_W:0] rounded;
    rounded = value + (MUL_W + 1)'(1 << (DROP - 1));
    return rounded[DROP+PROD_W-1:DROP];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Round to 12 bits, symmetric so no product overflows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && i_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_x_r.re  <= round_x(i_sample.re);
      in_x_r.im  <= round_x(i_sample.im);
      in_count_r <= i_count;
    end
  end

  // Pairing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      pair_high_r <= 1'b0;
      pair_idx_r  <= '0;
    end else if (in_valid_r) begin
      pair_high_r <= !pair_high_r;
      if (pair_high_r) begin
        pair_idx_r <= pair_idx_r + 1'b1;
      end
    end
  end

  assign pair_done = in_valid_r && pair_high_r;

  always_ff @(posedge i_clk) begin
    if (in_valid_r && !pair_high_r) begin
      even_x_r <= in_x_r;
      even_count_r <= in_count_r;
    end
  end

  // Delay lines
  // Both lines are read when a pair completes and rewritten in the next cycle, the long line
  // with what the short line returned. A pair completes at most every second cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_wr_r <= 1'b0;
    end else begin
      line_wr_r <= pair_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_done) begin
      pair_x_r[0] <= even_x_r;
      pair_x_r[1] <= in_x_r;
      pair_count_r[0] <= even_count_r;
      pair_count_r[1] <= in_count_r;
    end
  end

  assign line_en   = pair_done || line_wr_r;
  assign line_addr = line_wr_r ? pair_idx_r - 1'b1 : pair_idx_r;

  jdb_ram_sp #(
      .WIDTH(PAIR_W),
      .DEPTH(LINE_DEPTH)
  ) u_short_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (line_wr_r),
      .i_addr (line_addr),
      .i_wdata({pair_x_r[1], pair_x_r[0]}),
      .o_rdata(short_rword)
  );

  jdb_ram_sp #(
      .WIDTH(PAIR_W),
      .DEPTH(LINE_DEPTH)
  ) u_long_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (line_wr_r),
      .i_addr (line_addr),
      .i_wdata(short_rword),
      .o_rdata(long_rword)
  );

  assign short_rdata[0] = short_rword[PAIR_W/2-1:0];
  assign short_rdata[1] = short_rword[PAIR_W-1:PAIR_W/2];
  assign long_rdata[0] = long_rword[PAIR_W/2-1:0];
  assign long_rdata[1] = long_rword[PAIR_W-1:PAIR_W/2];

  // Product line
  // The old pair is read when a pair completes. New products are written in any other
  // cycle, at most two cycles after they are packed, before the next pair can be packed.
  assign window = (FILL_W'(i_window) > FILL_W'(WIN_MAX)) ? FILL_W'(WIN_MAX) : FILL_W'(i_window);
  assign prod_rd = pair_done;
  assign prod_rd_addr = PROD_ADDR_W'(pair_idx_r) - PROD_ADDR_W'(window >> 1);
  assign prod_wr = prod_pend_r && !prod_rd;

  jdb_ram_sp #(
      .WIDTH(2 * TERMS_W),
      .DEPTH(PROD_DEPTH)
  ) u_prod_line (
      .i_clk  (i_clk),
      .i_en   (prod_rd || prod_wr),
      .i_we   (prod_wr),
      .i_addr (prod_rd ? prod_rd_addr : prod_wr_addr_r),
      .i_wdata(prod_wword_r),
      .o_rdata(prod_rword)
  );

  // Lane operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_load_r <= 1'b0;
      lane_high_r <= 1'b0;
    end else begin
      lane_load_r <= line_wr_r;
      lane_high_r <= lane_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_wr_r) begin
      for (int h = 0; h < 2; h++) begin
        lane_x_r[h] <= pair_x_r[h];
        lane_x4_r[h] <= short_rdata[h];
        lane_x8_r[h] <= long_rdata[h];
        lane_old_r[h] <= prod_rword[h*TERMS_W+:TERMS_W];
        lane_count_r[h] <= pair_count_r[h];
      end
    end
  end

  assign lane_valid = lane_load_r || lane_high_r;
  assign lane_sel = lane_high_r;
  assign lane_x = lane_x_r[lane_sel];
  assign lane_x4 = lane_x4_r[lane_sel];
  assign lane_x8 = lane_x8_r[lane_sel];
  assign lane_old = (i_lag == FFT_8K) ? lane_x8 : lane_x4;

  // Sum scale, ceil(log2 W), travels with the sums because a restart can change W
  always_comb begin
    scale = '0;
    for (int b = 0; b < $clog2(WIN_MAX); b++) begin
      if (window > FILL_W'(1 << b)) begin
        scale = SUM_SCALE_W'(b + 1);
      end
    end
  end

  // Window control, per lane sample
  assign lag4_ok = run_r >= RUN_W'(LAG_SHORT);
  assign lag8_ok = run_r >= RUN_W'(LAG_LONG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      restart_pend_r <= 1'b1;
      fill_r <= '0;
      run_r <= '0;
      full4_r <= '0;
      full8_r <= '0;
    end else begin
      if (i_restart) begin
        restart_pend_r <= 1'b1;
      end else if (lane_valid) begin
        restart_pend_r <= 1'b0;
      end
      if (lane_valid) begin
        if (!lag8_ok) begin
          run_r <= run_r + 1'b1;
        end
        if (restart_pend_r) begin
          fill_r  <= FILL_W'(1);
          full4_r <= FILL_W'(lag4_ok);
          full8_r <= FILL_W'(lag8_ok);
        end else begin
          if (fill_r < window) begin
            fill_r <= fill_r + 1'b1;
          end
          if (lag4_ok && (full4_r < window)) begin
            full4_r <= full4_r + 1'b1;
          end
          if (lag8_ok && (full8_r < window)) begin
            full8_r <= full8_r + 1'b1;
          end
        end
      end
    end
  end

  // Multiply: x conj(x delayed), |x|^2 and |x delayed|^2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= lane_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_valid) begin
      m1_ac4_r <= MUL_W'(lane_x.re) * MUL_W'(lane_x4.re);
      m1_bd4_r <= MUL_W'(lane_x.im) * MUL_W'(lane_x4.im);
      m1_bc4_r <= MUL_W'(lane_x.im) * MUL_W'(lane_x4.re);
      m1_ad4_r <= MUL_W'(lane_x.re) * MUL_W'(lane_x4.im);
      m1_ac8_r <= MUL_W'(lane_x.re) * MUL_W'(lane_x8.re);
      m1_bd8_r <= MUL_W'(lane_x.im) * MUL_W'(lane_x8.im);
      m1_bc8_r <= MUL_W'(lane_x.im) * MUL_W'(lane_x8.re);
      m1_ad8_r <= MUL_W'(lane_x.re) * MUL_W'(lane_x8.im);
      m1_aa_r <= MUL_W'(lane_x.re) * MUL_W'(lane_x.re);
      m1_bb_r <= MUL_W'(lane_x.im) * MUL_W'(lane_x.im);
      m1_cc_r <= MUL_W'(lane_old.re) * MUL_W'(lane_old.re);
      m1_dd_r <= MUL_W'(lane_old.im) * MUL_W'(lane_old.im);
      m1_old_r <= lane_old_r[lane_sel];
      m1_count_r <= lane_count_r[lane_sel];
      m1_clear_r <= restart_pend_r;
      m1_sub_r <= !restart_pend_r && (fill_r >= window);
      m1_lag4_r <= lag4_ok;
      m1_lag8_r <= lag8_ok;
      m1_lag_old_r <= (i_lag == FFT_8K) ? lag8_ok : lag4_ok;
      m1_full4_r <= !restart_pend_r && lag4_ok && (full4_r >= window - 1'b1);
      m1_full8_r <= !restart_pend_r && lag8_ok && (full8_r >= window - 1'b1);
      m1_live4_r <= !restart_pend_r && lag4_ok && (fill_r >= window - 1'b1);
      m1_live8_r <= !restart_pend_r && lag8_ok && (fill_r >= window - 1'b1);
      m1_scale_r <= scale;
    end
  end

  // Products, rounded to 16 bits and zero until the delay line holds real samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2_valid_r <= 1'b0;
    end else begin
      m2_valid_r <= m1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m1_valid_r) begin
      m2_new_r.p4_re <= m1_lag4_r ? round_prod(
          (MUL_W + 1)'(m1_ac4_r) + (MUL_W + 1)'(m1_bd4_r)
      ) : '0;
      m2_new_r.p4_im <= m1_lag4_r ? round_prod(
          (MUL_W + 1)'(m1_bc4_r) - (MUL_W + 1)'(m1_ad4_r)
      ) : '0;
      m2_new_r.p8_re <= m1_lag8_r ? round_prod(
          (MUL_W + 1)'(m1_ac8_r) + (MUL_W + 1)'(m1_bd8_r)
      ) : '0;
      m2_new_r.p8_im <= m1_lag8_r ? round_prod(
          (MUL_W + 1)'(m1_bc8_r) - (MUL_W + 1)'(m1_ad8_r)
      ) : '0;
      m2_new_r.energy <= round_prod((MUL_W + 1)'(m1_aa_r) + (MUL_W + 1)'(m1_bb_r));
      m2_new_r.energy_old <= m1_lag_old_r ? round_prod(
          (MUL_W + 1)'(m1_cc_r) + (MUL_W + 1)'(m1_dd_r)
      ) : '0;
      m2_old_r <= m1_sub_r ? m1_old_r : '0;
      m2_count_r <= m1_count_r;
      m2_clear_r <= m1_clear_r;
      m2_full4_r <= m1_full4_r;
      m2_full8_r <= m1_full8_r;
      m2_live4_r <= m1_live4_r;
      m2_live8_r <= m1_live8_r;
      m2_scale_r <= m1_scale_r;
    end
  end

  // Pack products for the product line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      prod_high_r <= 1'b0;
      prod_pend_r <= 1'b0;
      prod_wr_addr_r <= '0;
    end else begin
      if (m2_valid_r) begin
        prod_high_r <= !prod_high_r;
      end
      if (m2_valid_r && prod_high_r) begin
        prod_pend_r <= 1'b1;
      end else if (prod_wr) begin
        prod_pend_r <= 1'b0;
      end
      if (prod_wr) begin
        prod_wr_addr_r <= prod_wr_addr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r && !prod_high_r) begin
      prod_low_r <= m2_new_r;
    end
    if (m2_valid_r && prod_high_r) begin
      prod_wword_r <= {m2_new_r, prod_low_r};
    end
  end

  // Difference with the product leaving the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= m2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r) begin
      d_diff_r[0] <= DIFF_W'(m2_new_r.p4_re) - DIFF_W'(m2_old_r.p4_re);
      d_diff_r[1] <= DIFF_W'(m2_new_r.p4_im) - DIFF_W'(m2_old_r.p4_im);
      d_diff_r[2] <= DIFF_W'(m2_new_r.p8_re) - DIFF_W'(m2_old_r.p8_re);
      d_diff_r[3] <= DIFF_W'(m2_new_r.p8_im) - DIFF_W'(m2_old_r.p8_im);
      d_diff_r[4] <= DIFF_W'({1'b0, m2_new_r.energy}) - DIFF_W'({1'b0, m2_old_r.energy});
      d_diff_r[5] <= DIFF_W'({1'b0, m2_new_r.energy_old}) - DIFF_W'({1'b0, m2_old_r.energy_old});
      d_count_r   <= m2_count_r;
      d_clear_r   <= m2_clear_r;
      d_full4_r   <= m2_full4_r;
      d_full8_r   <= m2_full8_r;
      d_live4_r   <= m2_live4_r;
      d_live8_r   <= m2_live8_r;
      d_scale_r   <= m2_scale_r;
    end
  end

  // Moving sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      for (int t = 0; t < TERMS; t++) begin
        sum_r[t] <= (d_clear_r ? '0 : sum_r[t]) + SUM_W'($signed(d_diff_r[t]));
      end
      o_count <= d_count_r;
      o_full4 <= d_full4_r;
      o_full8 <= d_full8_r;
      o_live4 <= d_live4_r;
      o_live8 <= d_live8_r;
      o_scale <= d_scale_r;
    end
  end

  assign o_p4_re = sum_r[0];
  assign o_p4_im = sum_r[1];
  assign o_p8_re = sum_r[2];
  assign o_p8_im = sum_r[3];
  assign o_energy = sum_r[4];
  assign o_energy_old = sum_r[5];

`ifndef SYNTHESIS
  a_pair_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_done |=> !pair_done);

  a_prod_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m2_valid_r && prod_high_r |-> !prod_pend_r || prod_wr);

  a_window_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> !i_window[0]);

  a_energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_energy[SUM_W-1]);

  a_energy_old_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_energy_old[SUM_W-1]);

  a_run_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_W'(LAG_LONG));

  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_r <= FILL_W'(WIN_MAX) && full4_r <= FILL_W'(WIN_MAX) && full8_r <= FILL_W'(WIN_MAX));
`endif

endmodule
