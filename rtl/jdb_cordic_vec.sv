// Placeholder with the final ports, replaced by the unit's logic
module jdb_cordic_vec #(
  parameter int WIDTH = 18,
  parameter int ANGLE_W = 18,
  parameter int ITER = 16,
  localparam int LATENCY = (ITER + 1) / 2 + 2
) (
  input  logic                      i_clk,
  input  logic                      i_valid,
  input  logic signed [WIDTH-1:0]   i_re,
  input  logic signed [WIDTH-1:0]   i_im,
  output logic                      o_valid,
  output logic        [WIDTH-1:0]   o_mag,
  output logic signed [ANGLE_W-1:0] o_angle
);
  assign o_valid = '0;
  assign o_mag = '0;
  assign o_angle = '0;
endmodule
