// Pipelined CORDIC rotator. The first stage turns the input by a multiple of 90 degrees
// so the residual angle lies within 45 degrees, each following stage does two iterations,
// and the last stage removes the CORDIC gain with one constant multiply, then rounds and
// saturates.
module jdb_cordic_rot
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
    input  logic signed [ANGLE_W-1:0] i_angle,
    output logic                      o_valid,
    output logic signed [  WIDTH-1:0] o_re,
    output logic signed [  WIDTH-1:0] o_im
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
  localparam logic signed [WIDTH-1:0] OUT_MAX = {1'b0, {(WIDTH - 1) {1'b1}}};
  localparam logic signed [WIDTH-1:0] OUT_MIN = {1'b1, {(WIDTH - 1) {1'b0}}};
  localparam logic [ANGLE_W-1:0] EIGHTH_TURN = ANGLE_W'(1) << (ANGLE_W - 3);

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  logic [ANGLE_W-1:0] angle_offset;
  logic [1:0] quadrant;
  logic signed [ANGLE_W-3:0] residual;
  xy_t re_ext;
  xy_t im_ext;

  logic valid_pre_r;
  xy_t x_pre_r;
  xy_t y_pre_r;
  z_t z_pre_r;

  logic chain_valid;
  xy_t chain_x;
  xy_t chain_y;

  // The fraction bits drop out in the output shift, and the residual angle is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  z_t chain_z;
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_out_r;

  // Quadrant pre-rotation
  assign angle_offset = i_angle + EIGHTH_TURN;
  assign quadrant = angle_offset[ANGLE_W-1-:2];
  assign residual = {~angle_offset[ANGLE_W-3], angle_offset[ANGLE_W-4:0]};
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
      unique case (quadrant)
        2'd0: begin
          x_pre_r <= re_ext;
          y_pre_r <= im_ext;
        end
        2'd1: begin
          x_pre_r <= -im_ext;
          y_pre_r <= re_ext;
        end
        2'd2: begin
          x_pre_r <= -re_ext;
          y_pre_r <= -im_ext;
        end
        default: begin
          x_pre_r <= im_ext;
          y_pre_r <= -re_ext;
        end
      endcase
      z_pre_r <= z_t'(residual) <<< Z_GUARD;
    end
  end

  // Two iterations per stage
  jdb_cordic_chain #(
      .XY_W     (XY_W),
      .Z_W      (Z_W),
      .VECTORING(1'b0),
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

  // Gain compensation, rounding and saturation
  assign prod_re = PROD_W'(chain_x) * PROD_W'(GAIN) + ROUND;
  assign prod_im = PROD_W'(chain_y) * PROD_W'(GAIN) + ROUND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
    end else begin
      valid_out_r <= chain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_valid) begin
      o_re <= saturate(prod_re[PROD_W-1:DROP]);
      o_im <= saturate(prod_im[PROD_W-1:DROP]);
    end
  end

  assign o_valid = valid_out_r;

  function automatic logic signed [WIDTH-1:0] saturate(input logic signed [HEAD_W-1:0] value);
    if (value > HEAD_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (value < HEAD_W'(OUT_MIN)) begin
      return OUT_MIN;
    end else begin
      return WIDTH'(value);
    end
  endfunction

  if (ANGLE_W < 4 || ITER < 2) begin : g_bad_size
    $error("jdb_cordic_rot: ANGLE_W must be at least 4 and ITER at least 2");
  end

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
