// Placeholder with the final ports, replaced by the unit's logic
module jdb_recip #(
  parameter int IN_W = 32,
  parameter int OUT_W = 18,
  localparam int EXP_W = $clog2(IN_W + 1),
  localparam int LATENCY = 8
) (
  input  logic             i_clk,
  input  logic             i_valid,
  input  logic [IN_W-1:0]  i_x,
  output logic             o_valid,
  output logic [OUT_W-1:0] o_mant,
  output logic [EXP_W-1:0] o_shift,
  output logic             o_zero
);
  assign o_valid = '0;
  assign o_mant = '0;
  assign o_shift = '0;
  assign o_zero = '0;
endmodule
