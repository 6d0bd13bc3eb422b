// Placeholder with the final ports, replaced by the unit's logic
module jdb_cmult #(
  parameter int A_W = 18,
  parameter int B_W = 18,
  parameter int OUT_W = 18,
  parameter int SHIFT = 17,
  localparam int LATENCY = 3
) (
  input  logic                    i_clk,
  input  logic                    i_valid,
  input  logic                    i_conj_b,
  input  logic signed [A_W-1:0]   i_a_re,
  input  logic signed [A_W-1:0]   i_a_im,
  input  logic signed [B_W-1:0]   i_b_re,
  input  logic signed [B_W-1:0]   i_b_im,
  output logic                    o_valid,
  output logic signed [OUT_W-1:0] o_re,
  output logic signed [OUT_W-1:0] o_im
);
  assign o_valid = '0;
  assign o_re = '0;
  assign o_im = '0;
endmodule
