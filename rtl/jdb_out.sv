// Placeholder with the final ports, replaced by the unit's logic
module jdb_out
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_chan_rst_n,
  input  logic i_valid,
  input  eq_beat_t i_beat,
  output logic o_space_ok,
  output logic o_axis_tvalid,
  input  logic i_axis_tready,
  output logic [63:0] o_axis_tdata,
  output logic o_axis_tlast,
  output logic [15:0] o_axis_tuser,
  output logic o_symbol_out
);

  assign o_space_ok = '0;
  assign o_axis_tvalid = '0;
  assign o_axis_tdata = '0;
  assign o_axis_tlast = '0;
  assign o_axis_tuser = '0;
  assign o_symbol_out = '0;

endmodule
