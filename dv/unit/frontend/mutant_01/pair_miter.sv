// Both correlators from one reset and equal starting state: the pair registers never differ
module pair_miter
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_restart,
    input logic [PREFIX_W-1:0] i_window,
    input logic i_valid,
    input iq16_t i_sample,
    input sample_count_t i_count
);

  logic first_r = 1'b1;

  jdb_acq_corr gold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (i_run),
      .i_restart(i_restart),
      .i_window (i_window),
      .i_valid  (i_valid),
      .i_sample (i_sample),
      .i_count  (i_count),
      .o_valid  (),
      .o_count  (),
      .o_full4  (),
      .o_full8  (),
      .o_live4  (),
      .o_live8  (),
      .o_p4_re  (),
      .o_p4_im  (),
      .o_p8_re  (),
      .o_p8_im  (),
      .o_energy (),
      .o_scale  ()
  );

  jdb_acq_corr_mutant gate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (i_run),
      .i_restart(i_restart),
      .i_window (i_window),
      .i_valid  (i_valid),
      .i_sample (i_sample),
      .i_count  (i_count),
      .o_valid  (),
      .o_count  (),
      .o_full4  (),
      .o_full8  (),
      .o_live4  (),
      .o_live8  (),
      .o_p4_re  (),
      .o_p4_im  (),
      .o_p8_re  (),
      .o_p8_im  (),
      .o_energy (),
      .o_scale  ()
  );

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Reset and equal state in the first cycle
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (gold.in_valid_r == gate.in_valid_r);
      assume (gold.in_x_r == gate.in_x_r);
      assume (gold.in_count_r == gate.in_count_r);
      assume (gold.pair_high_r == gate.pair_high_r);
      assume (gold.even_x_r == gate.even_x_r);
      assume (gold.even_count_r == gate.even_count_r);
      assume (gold.pair_x_r == gate.pair_x_r);
      assume (gold.pair_count_r == gate.pair_count_r);
    end
  end

  always_comb begin
    assert (gold.pair_x_r == gate.pair_x_r);
    assert (gold.pair_count_r == gate.pair_count_r);
  end

endmodule
