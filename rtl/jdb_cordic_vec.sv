// Pipelined CORDIC in vectoring mode: magnitude and angle of a complex input. The first
// stage moves the left half-plane to the right by a half turn, each following stage
// does two iterations, and the last stage removes the CORDIC gain from the magnitude
// and rounds the angle.
module jdb_cordic_vec
  import jdb_cordic_pkg::*;
#(
    parameter int WIDTH = 18,
    parameter int ANGLE_W = 18,
    parameter int ITER = 16,
    localparam int LATENCY = (ITER + 1) / 2 + 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [  WIDTH-1:0] i_re,
    input  logic signed [  WIDTH-1:0] i_im,
    output logic                      o_valid,
    output logic        [  WIDTH-1:0] o_mag,
    output logic signed [ANGLE_W-1:0] o_angle
);

  // Two bits of headroom for the CORDIC gain of 1.65 on a diagonal input
  localparam int HEADROOM = 2;
  localparam int GUARD = xy_guard(ITER);
  localparam int Z_GUARD = angle_guard(ITER);
  localparam int XY_W = WIDTH + HEADROOM + GUARD;
  localparam int Z_W = ANGLE_W + Z_GUARD;
  localparam int GAIN_FRAC = WIDTH + 2;
  localparam int PROD_W = XY_W + GAIN_FRAC + 1;
  localparam int DROP = GUARD + GAIN_FRAC;
  localparam int HEAD_W = PROD_W - DROP;
  localparam logic signed [GAIN_FRAC:0] GAIN = (GAIN_FRAC + 1)'(inverse_gain(ITER, GAIN_FRAC));
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) <<< (DROP - 1);
  localparam logic [WIDTH-1:0] MAG_MAX = '1;
  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);
  localparam logic [Z_W-1:0] ANGLE_ROUND = Z_W'(1) << (Z_GUARD - 1);

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  xy_t re_ext;
  xy_t im_ext;

  logic valid_pre_r;
  xy_t x_pre_r;
  xy_t y_pre_r;
  z_t z_pre_r;

  logic chain_valid;
  xy_t chain_x;
  z_t chain_z;

  // Only the magnitude and the rounded angle leave the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] prod_mag;
  z_t angle_rounded;
  xy_t chain_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_out_r;

  // Half-turn pre-rotation
  assign re_ext = xy_t'(i_re) <<< GUARD;
  assign im_ext = xy_t'(i_im) <<< GUARD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pre_r <= 1'b0;
    end else begin
      valid_pre_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_re[WIDTH-1]) begin
        x_pre_r <= -re_ext;
        y_pre_r <= -im_ext;
        z_pre_r <= HALF_TURN;
      end else begin
        x_pre_r <= re_ext;
        y_pre_r <= im_ext;
        z_pre_r <= '0;
      end
    end
  end

  // Two iterations per stage
  jdb_cordic_chain #(
      .XY_W     (XY_W),
      .Z_W      (Z_W),
      .VECTORING(1'b1),
      .ITER     (ITER)
  ) u_chain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pre_r),
      .i_x    (x_pre_r),
      .i_y    (y_pre_r),
      .i_z    (z_pre_r),
      .o_valid(chain_valid),
      .o_x    (chain_x),
      .o_y    (chain_y),
      .o_z    (chain_z)
  );

  // Gain compensation and angle rounding
  assign prod_mag = PROD_W'(chain_x) * PROD_W'(GAIN) + ROUND;
  assign angle_rounded = chain_z + ANGLE_ROUND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
    end else begin
      valid_out_r <= chain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_valid) begin
      o_mag   <= saturate(prod_mag[PROD_W-1:DROP]);
      o_angle <= angle_rounded[Z_W-1-:ANGLE_W];
    end
  end

  assign o_valid = valid_out_r;

  // x stays non-negative after the pre-rotation, so only the top needs a clamp
  function automatic logic [WIDTH-1:0] saturate(input logic signed [HEAD_W-1:0] value);
    if (value[HEAD_W-1]) begin
      return '0;
    end else if (value > HEAD_W'({1'b0, MAG_MAX})) begin
      return MAG_MAX;
    end else begin
      return WIDTH'(value);
    end
  endfunction

  if (ANGLE_W < 4 || ITER < 2) begin : g_bad_size
    $error("jdb_cordic_vec: ANGLE_W must be at least 4 and ITER at least 2");
  end

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
