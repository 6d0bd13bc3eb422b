// Flat-port wrapper around the pass-1 tracker for the C++ testbench
module tb_cp_track
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [2:0] i_state,
    input logic i_p1_start,
    input logic [SYM_W-1:0] i_symbol,
    input logic i_mode,
    input logic [CP_PTR_W-1:0] i_cp_count,
    output logic o_p1_done,
    output logic o_bin_rd_en,
    output logic [IDX_W-1:0] o_bin_rd_addr,
    input logic [17:0] i_bin_re,
    input logic [17:0] i_bin_im,
    output logic o_cp_rd_en,
    output logic [CP_PTR_W-1:0] o_cp_rd_ptr,
    input logic [IDX_W-1:0] i_cp_index,
    input logic i_cp_ref,
    input logic i_cp_excluded,
    output logic o_store_rd_en,
    output logic [IDX_W-1:0] o_store_rd_addr,
    input logic [17:0] i_est_re,
    input logic [17:0] i_est_im,
    input logic i_est_valid,
    input logic [31:0] i_pred_phase,
    input logic [31:0] i_pred_delay,
    output logic o_fit_valid,
    output logic o_fit_ok,
    output logic [SYM_W-1:0] o_fit_symbol,
    output logic [31:0] o_fit_phase_delta,
    output logic [31:0] o_fit_delay_delta,
    output logic [31:0] o_fit_phase,
    output logic [31:0] o_fit_delay,
    output logic [15:0] o_fit_quality,
    output logic o_solve_start,
    output logic o_solve_done
);

  bank_cfg_t [1:0] bank_cfg;
  frame_tag_t tag;
  iq18_t bin;
  iq18_t est;
  fit_t fit;
  logic cp_rd_bank;

  always_comb begin
    bank_cfg = '0;
    bank_cfg[1].cp_count = i_cp_count;
    bank_cfg[1].mode = fft_mode_e'(i_mode);
    tag = '0;
    tag.symbol = i_symbol;
    tag.mode = fft_mode_e'(i_mode);
    tag.cfg_bank = 1'b1;
    bin.re = i_bin_re;
    bin.im = i_bin_im;
    est.re = i_est_re;
    est.im = i_est_im;
  end

  jdb_cp_track u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (chan_state_e'(i_state)),
      .i_bank_cfg      (bank_cfg),
      .i_p1_start      (i_p1_start),
      .i_p1_tag        (tag),
      .o_p1_done       (o_p1_done),
      .o_bin_rd_en     (o_bin_rd_en),
      .o_bin_rd_addr   (o_bin_rd_addr),
      .i_bin_rd_data   (bin),
      .o_cp_rd_en      (o_cp_rd_en),
      .o_cp_rd_bank    (cp_rd_bank),
      .o_cp_rd_ptr     (o_cp_rd_ptr),
      .i_cp_rd_index   (i_cp_index),
      .i_cp_rd_ref     (i_cp_ref),
      .i_cp_rd_excluded(i_cp_excluded),
      .o_store_rd_en   (o_store_rd_en),
      .o_store_rd_addr (o_store_rd_addr),
      .i_store_rd_est  (est),
      .i_store_rd_valid(i_est_valid),
      .i_pred_phase    (i_pred_phase),
      .i_pred_delay    (i_pred_delay),
      .o_fit           (fit)
  );

  assign o_fit_valid = fit.valid;
  assign o_fit_ok = fit.ok;
  assign o_fit_symbol = fit.symbol;
  assign o_fit_phase_delta = fit.phase_delta;
  assign o_fit_delay_delta = fit.delay_delta;
  assign o_fit_phase = fit.phase;
  assign o_fit_delay = fit.delay;
  assign o_fit_quality = fit.quality;

  // Solver handshake, for its schedule check
  assign o_solve_start = u_dut.u_solve.i_start;
  assign o_solve_done = u_dut.u_solve.o_done;

`ifndef SYNTHESIS
  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cp_rd_en |-> cp_rd_bank);
`endif

endmodule
