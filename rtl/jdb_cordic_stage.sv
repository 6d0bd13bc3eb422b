// One or two registered CORDIC iterations in rotation or vectoring mode
module jdb_cordic_stage #(
    parameter int XY_W = 24,
    parameter int Z_W = 24,
    parameter bit VECTORING = 1'b0,
    parameter int FIRST = 0,
    parameter int COUNT = 2,
    parameter logic [Z_W-1:0] ATAN_FIRST = '0,
    parameter logic [Z_W-1:0] ATAN_SECOND = '0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [XY_W-1:0] i_x,
    input  logic signed [XY_W-1:0] i_y,
    input  logic signed [ Z_W-1:0] i_z,
    output logic                   o_valid,
    output logic signed [XY_W-1:0] o_x,
    output logic signed [XY_W-1:0] o_y,
    output logic signed [ Z_W-1:0] o_z
);

  logic signed [XY_W-1:0] x_mid;
  logic signed [XY_W-1:0] y_mid;
  logic signed [ Z_W-1:0] z_mid;
  logic signed [XY_W-1:0] x_end;
  logic signed [XY_W-1:0] y_end;
  logic signed [ Z_W-1:0] z_end;

  always_comb begin
    iterate(i_x, i_y, i_z, FIRST, ATAN_FIRST, x_mid, y_mid, z_mid);
    if (COUNT > 1) begin
      iterate(x_mid, y_mid, z_mid, FIRST + 1, ATAN_SECOND, x_end, y_end, z_end);
    end else begin
      x_end = x_mid;
      y_end = y_mid;
      z_end = z_mid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_x <= x_end;
      o_y <= y_end;
      o_z <= z_end;
    end
  end

  // Rotate by +atan(2^-shift) when up is set, else by its negative. Rotation mode steers
  // z to zero and vectoring mode steers y to zero. In both modes z moves by minus the
  // rotation applied, so vectoring leaves the vector's angle in z.
  task automatic iterate(input logic signed [XY_W-1:0] x, input logic signed [XY_W-1:0] y,
                         input logic signed [Z_W-1:0] z, input int shift,
                         input logic [Z_W-1:0] atan, output logic signed [XY_W-1:0] x_next,
                         output logic signed [XY_W-1:0] y_next,
                         output logic signed [Z_W-1:0] z_next);
    logic up;
    up = VECTORING ? y[XY_W-1] : ~z[Z_W-1];
    if (up) begin
      x_next = x - (y >>> shift);
      y_next = y + (x >>> shift);
      z_next = z - atan;
    end else begin
      x_next = x + (y >>> shift);
      y_next = y - (x >>> shift);
      z_next = z + atan;
    end
  endtask

`ifndef SYNTHESIS
  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  // Vectoring turns toward the positive x axis, so x never shrinks there
  if (VECTORING) begin : g_check_vectoring
    a_x_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_valid && !i_x[XY_W-1] |=> o_x >= $past(
        i_x
    ));
  end
`endif

endmodule
