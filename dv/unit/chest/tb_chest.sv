// Estimator testbench top: flat ports for the C++ harness and a coefficient table stub
module tb_chest
  import jdb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [2:0] i_state,
    input  logic       i_gear,
    input  logic       i_restart,
    input  logic [15:0] i_restart_symbol,
    input  logic       i_skip_valid,
    input  logic [15:0] i_skip_symbol,
    input  logic       i_sweep,
    output logic       o_sweep_busy,

    // Bank settings, the same for both banks
    input logic [15:0] i_gain,
    input logic [ 3:0] i_half,
    input logic [ 3:0] i_avg_acq,
    input logic [ 3:0] i_avg_track,
    input logic [ 3:0] i_noise_avg,
    input logic [15:0] i_age_limit,

    // Coefficient table writes
    input logic        i_coef_we,
    input logic        i_coef_wbank,
    input logic [ 7:0] i_coef_waddr,
    input logic [17:0] i_coef_wdata,

    // Pass 2
    input  logic        i_p2_start,
    input  logic [15:0] i_p2_symbol,
    input  logic        i_p2_bank,
    input  logic        i_p2_mode,
    input  logic        i_valid,
    input  logic        i_pad,
    input  logic        i_first,
    input  logic        i_last,
    input  logic [12:0] i_index,
    input  logic [17:0] i_bin_re,
    input  logic [17:0] i_bin_im,
    input  logic [ 5:0] i_info,
    output logic        o_valid,
    output logic        o_pad,
    output logic        o_first,
    output logic        o_last,
    output logic [12:0] o_index,
    output logic [17:0] o_bin_re,
    output logic [17:0] o_bin_im,
    output logic [ 5:0] o_info,
    output logic [17:0] o_est_re,
    output logic [17:0] o_est_im,
    output logic        o_est_valid,
    output logic        o_est_filled,
    output logic [15:0] o_noise,

    // Pass 1
    input  logic        i_p1_rd_en,
    input  logic [12:0] i_p1_rd_addr,
    output logic [17:0] o_p1_re,
    output logic [17:0] o_p1_im,
    output logic        o_p1_valid,

    output logic        o_mer_valid,
    output logic [15:0] o_mer,
    output logic        o_bank_error
);

  bank_cfg_t [1:0] bank_cfg;
  frame_tag_t tag_r;
  p2_beat_t beat;
  sc_info_t info;
  p2_beat_t est_beat;
  sc_info_t est_info;
  iq18_t est;
  iq18_t p1_est;
  logic coef_rd_en;
  logic coef_rd_bank;
  logic [7:0] coef_rd_addr;
  logic signed [17:0] coef_rd_data;
  logic signed [17:0] coef_table[2][256];
  logic signed [17:0] coef_pipe_r;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_cfg[b] = '0;
      bank_cfg[b].mode = fft_mode_e'(i_p2_mode);
      bank_cfg[b].pilot_gain = i_gain;
      bank_cfg[b].est_half = i_half;
      bank_cfg[b].est_avg_acq = i_avg_acq;
      bank_cfg[b].est_avg_track = i_avg_track;
      bank_cfg[b].est_noise_avg = i_noise_avg;
      bank_cfg[b].est_age_limit = i_age_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p2_start) begin
      tag_r <= '0;
      tag_r.symbol <= i_p2_symbol;
      tag_r.cfg_bank <= i_p2_bank;
      tag_r.mode <= fft_mode_e'(i_p2_mode);
    end
  end

  // The tag is shown combinationally in the start cycle, as the sequencer does
  frame_tag_t tag;
  always_comb begin
    tag = tag_r;
    if (i_p2_start) begin
      tag = '0;
      tag.symbol = i_p2_symbol;
      tag.cfg_bank = i_p2_bank;
      tag.mode = fft_mode_e'(i_p2_mode);
    end
  end

  // Coefficient table with the map's two-cycle read
  always_ff @(posedge i_clk) begin
    if (i_coef_we) begin
      coef_table[i_coef_wbank][i_coef_waddr] <= i_coef_wdata;
    end
    coef_pipe_r  <= coef_table[coef_rd_bank][coef_rd_addr];
    coef_rd_data <= coef_pipe_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bank_error <= 1'b0;
    end else if (coef_rd_en && coef_rd_bank != tag.cfg_bank) begin
      o_bank_error <= 1'b1;
    end
  end

  always_comb begin
    beat.valid = i_valid;
    beat.pad = i_pad;
    beat.first = i_first;
    beat.last = i_last;
    beat.index = i_index;
    beat.bin.re = i_bin_re;
    beat.bin.im = i_bin_im;
    info = i_info;
  end

  jdb_chest u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (chan_state_e'(i_state)),
      .i_gear        (i_gear),
      .i_restart     (i_restart),
      .i_restart_symbol (i_restart_symbol),
      .i_skip_valid  (i_skip_valid),
      .i_skip_symbol (i_skip_symbol),
      .i_sweep       (i_sweep),
      .o_sweep_busy  (o_sweep_busy),
      .i_bank_cfg    (bank_cfg),
      .i_p2_start    (i_p2_start),
      .i_p2_tag      (tag),
      .o_coef_rd_en  (coef_rd_en),
      .o_coef_rd_bank(coef_rd_bank),
      .o_coef_rd_addr(coef_rd_addr),
      .i_coef_rd_data(coef_rd_data),
      .i_beat        (beat),
      .i_info        (info),
      .o_beat        (est_beat),
      .o_info        (est_info),
      .o_est         (est),
      .o_est_valid   (o_est_valid),
      .o_est_filled  (o_est_filled),
      .o_noise       (o_noise),
      .i_p1_rd_en    (i_p1_rd_en),
      .i_p1_rd_addr  (i_p1_rd_addr),
      .o_p1_est      (p1_est),
      .o_p1_valid    (o_p1_valid),
      .o_mer_valid   (o_mer_valid),
      .o_mer         (o_mer)
  );

  assign o_valid = est_beat.valid;
  assign o_pad = est_beat.pad;
  assign o_first = est_beat.first;
  assign o_last = est_beat.last;
  assign o_index = est_beat.index;
  assign o_bin_re = est_beat.bin.re;
  assign o_bin_im = est_beat.bin.im;
  assign o_info = est_info;
  assign o_est_re = est.re;
  assign o_est_im = est.im;
  assign o_p1_re = p1_est.re;
  assign o_p1_im = p1_est.im;

endmodule
