// Equalizer testbench top with flat ports
module tb_eq
  import jdb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [15:0] i_gain,
    input  logic        i_valid,
    input  logic        i_first,
    input  logic        i_last,
    input  logic        i_excluded,
    input  logic [12:0] i_index,
    input  logic [17:0] i_bin_re,
    input  logic [17:0] i_bin_im,
    input  logic [17:0] i_est_re,
    input  logic [17:0] i_est_im,
    input  logic        i_est_valid,
    input  logic [15:0] i_noise,
    output logic        o_valid,
    output logic        o_last,
    output logic [12:0] o_index,
    output logic [ 7:0] o_rel,
    output logic [15:0] o_re,
    output logic [15:0] o_im
);

  bank_cfg_t [1:0] bank_cfg;
  frame_tag_t tag;
  p2_beat_t beat;
  sc_info_t info;
  iq18_t est;
  eq_beat_t out;

  always_comb begin
    bank_cfg = '0;
    bank_cfg[0].pilot_gain = i_gain;
    tag = '0;
    beat = '0;
    beat.valid = i_valid;
    beat.first = i_first;
    beat.last = i_last;
    beat.index = i_index;
    beat.bin.re = i_bin_re;
    beat.bin.im = i_bin_im;
    info = '0;
    info.excluded = i_excluded;
    est.re = i_est_re;
    est.im = i_est_im;
  end

  jdb_eq u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_p2_tag   (tag),
      .i_p2_emit  (1'b1),
      .i_bank_cfg (bank_cfg),
      .i_beat     (beat),
      .i_info     (info),
      .i_est      (est),
      .i_est_valid(i_est_valid),
      .i_noise    (i_noise),
      .o_valid    (o_valid),
      .o_beat     (out)
  );

  assign o_last = out.last;
  assign o_index = out.index;
  assign o_rel = out.reliability;
  assign o_re = out.value.re;
  assign o_im = out.value.im;

endmodule
