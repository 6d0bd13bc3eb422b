// Placeholder with the final ports, replaced by the unit's logic
module jdb_map
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_chan_rst_n,
  input  chan_state_e i_state,
  input  tbus_req_t i_tbus,
  output tbus_rsp_t o_tbus,
  input  commit_req_t i_commit,
  output commit_status_t o_commit_status,
  output logic o_late,
  output logic o_mode_change,
  output bank_cfg_t [1:0] o_bank_cfg,
  output logic o_next_bank,
  input  sym_num_t i_next_symbol,
  input  logic i_sym_start,
  input  frame_tag_t i_sym_tag,
  input  logic i_sym_done,
  input  logic i_sym_done_bank,
  input  logic i_cp_rd_en,
  input  logic i_cp_rd_bank,
  input  logic [CP_PTR_W-1:0] i_cp_rd_ptr,
  output sc_index_t o_cp_rd_index,
  output logic o_cp_rd_ref,
  output logic o_cp_rd_excluded,
  input  logic i_coef_rd_en,
  input  logic i_coef_rd_bank,
  input  logic [7:0] i_coef_rd_addr,
  output logic signed [17:0] o_coef_rd_data,
  input  logic i_p2_start,
  input  frame_tag_t i_p2_tag,
  input  p2_beat_t i_p2_issue,
  output sc_info_t o_p2_info,
  input  logic i_sp_phase_valid,
  input  logic [8:0] i_sp_phase
);

  assign o_tbus = '0;
  assign o_commit_status = '0;
  assign o_late = '0;
  assign o_mode_change = '0;
  assign o_bank_cfg = '0;
  assign o_next_bank = '0;
  assign o_cp_rd_index = '0;
  assign o_cp_rd_ref = '0;
  assign o_cp_rd_excluded = '0;
  assign o_coef_rd_data = '0;
  assign o_p2_info = '0;

endmodule
