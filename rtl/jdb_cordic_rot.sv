// Placeholder with the final ports, replaced by the unit's logic
module jdb_cordic_rot #(
  parameter int WIDTH = 18,
  parameter int ANGLE_W = 18,
  parameter int ITER = 16,
  localparam int LATENCY = (ITER + 1) / 2 + 2
) (
  input  logic                      i_clk,
  input  logic                      i_valid,
  input  logic signed [WIDTH-1:0]   i_re,
  input  logic signed [WIDTH-1:0]   i_im,
  input  logic signed [ANGLE_W-1:0] i_angle,
  output logic                      o_valid,
  output logic signed [WIDTH-1:0]   o_re,
  output logic signed [WIDTH-1:0]   o_im
);
  assign o_valid = '0;
  assign o_re = '0;
  assign o_im = '0;
endmodule
