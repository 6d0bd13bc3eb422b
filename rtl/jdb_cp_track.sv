// Placeholder with the final ports, replaced by the unit's logic
module jdb_cp_track
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  chan_state_e i_state,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic i_p1_start,
  input  frame_tag_t i_p1_tag,
  output logic o_p1_done,
  output logic o_bin_rd_en,
  output sc_index_t o_bin_rd_addr,
  input  iq18_t i_bin_rd_data,
  output logic o_cp_rd_en,
  output logic o_cp_rd_bank,
  output logic [CP_PTR_W-1:0] o_cp_rd_ptr,
  input  sc_index_t i_cp_rd_index,
  input  logic i_cp_rd_ref,
  input  logic i_cp_rd_excluded,
  output logic o_store_rd_en,
  output sc_index_t o_store_rd_addr,
  input  iq18_t i_store_rd_est,
  input  logic i_store_rd_valid,
  input  turn32_t i_pred_phase,
  input  logic signed [31:0] i_pred_delay,
  output fit_t o_fit
);

  assign o_p1_done = '0;
  assign o_bin_rd_en = '0;
  assign o_bin_rd_addr = '0;
  assign o_cp_rd_en = '0;
  assign o_cp_rd_bank = '0;
  assign o_cp_rd_ptr = '0;
  assign o_store_rd_en = '0;
  assign o_store_rd_addr = '0;
  assign o_fit = '0;

endmodule
