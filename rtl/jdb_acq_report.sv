// Acquisition report: angle and metric of the P and R summed over the confirmed peaks.
// The summed P is shifted to 18 bits for the vectoring CORDIC, which gives the angle and
// |P|. The reciprocal of the summed R scales |P| into the metric |P|/R in units of 2^-16,
// and the metric shift undoes the input shift.
module jdb_acq_report
  import jdb_pkg::*;
#(
    parameter int ACC_W = 30,
    parameter int SHIFT_W = 5,
    parameter int SHIFT_MAX = 12,
    parameter int ANGLE_IN_W = 18
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,
    input sample_count_t i_ref_count,
    input logic [PREFIX_W-1:0] i_lead,
    input logic signed [ACC_W-1:0] i_acc_p_re,
    input logic signed [ACC_W-1:0] i_acc_p_im,
    input logic [ACC_W-1:0] i_acc_energy,
    input logic [SHIFT_W-1:0] i_angle_shift,
    output logic o_angle_valid,
    output logic signed [15:0] o_angle,
    output logic [15:0] o_metric,
    output sample_count_t o_boundary
);

  localparam int RECIP_W = 32;
  localparam int EXP_W = $clog2(RECIP_W + 1);
  localparam int ANGLE_W = 16;
  localparam int CORDIC_ITER = 16;
  localparam int METRIC_W = 16;
  localparam int MAG_PROD_W = 2 * ANGLE_IN_W;
  localparam int METRIC_LEFT = SHIFT_MAX - 1;
  localparam int SCALED_W = MAG_PROD_W + METRIC_LEFT;

  logic accept_r;
  logic report_start_r;
  logic signed [ANGLE_IN_W-1:0] angle_re_r;
  logic signed [ANGLE_IN_W-1:0] angle_im_r;
  logic [RECIP_W-1:0] recip_in_r;
  logic cordic_valid;
  logic [ANGLE_IN_W-1:0] cordic_mag;
  logic recip_valid;
  logic [ANGLE_IN_W-1:0] recip_mant;
  logic [EXP_W-1:0] recip_shift;
  logic recip_zero;
  logic [ANGLE_IN_W-1:0] recip_mant_r;
  logic [EXP_W-1:0] metric_shift_r;
  logic recip_zero_r;
  logic [MAG_PROD_W-1:0] mag_prod_r;
  logic [SCALED_W-1:0] scaled;
  sample_count_t boundary_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= 1'b0;
      report_start_r <= 1'b0;
    end else begin
      accept_r <= i_accept;
      report_start_r <= accept_r;
    end
  end

  // CORDIC and reciprocal inputs
  always_ff @(posedge i_clk) begin
    if (accept_r) begin
      angle_re_r <= ANGLE_IN_W'(i_acc_p_re >>> i_angle_shift);
      angle_im_r <= ANGLE_IN_W'(i_acc_p_im >>> i_angle_shift);
      recip_in_r <= RECIP_W'(i_acc_energy);
    end
  end

  jdb_cordic_vec #(
      .WIDTH  (ANGLE_IN_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (CORDIC_ITER)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(report_start_r),
      .i_re   (angle_re_r),
      .i_im   (angle_im_r),
      .o_valid(cordic_valid),
      .o_mag  (cordic_mag),
      .o_angle(o_angle)
  );

  jdb_recip #(
      .IN_W (RECIP_W),
      .OUT_W(ANGLE_IN_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(report_start_r),
      .i_x    (recip_in_r),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (recip_valid) begin
      recip_mant_r   <= recip_mant;
      metric_shift_r <= recip_shift + EXP_W'(SHIFT_MAX) - EXP_W'(i_angle_shift);
      recip_zero_r   <= recip_zero;
    end
    // The boundary is placed i_lead samples early. A late boundary cuts into the next
    // symbol, while an early one only moves the window deeper into the prefix.
    if (report_start_r) begin
      boundary_r <= i_ref_count + sample_count_t'(1) - sample_count_t'(i_lead);
    end
  end

  // Metric |P|/R in units of 2^-16: mag 2^angle_shift mant 2^-17 2^-recip_shift 2^16
  always_ff @(posedge i_clk) begin
    if (cordic_valid) begin
      mag_prod_r <= MAG_PROD_W'(cordic_mag) * MAG_PROD_W'(recip_mant_r);
    end
  end

  assign scaled = ({mag_prod_r, METRIC_LEFT'(0)}) >> metric_shift_r;

  always_comb begin
    if (recip_zero_r) begin
      o_metric = '0;
    end else if (|scaled[SCALED_W-1:METRIC_W]) begin
      o_metric = '1;
    end else begin
      o_metric = scaled[METRIC_W-1:0];
    end
  end

  assign o_angle_valid = cordic_valid;
  assign o_boundary = boundary_r;

`ifndef SYNTHESIS
  a_angle_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept_r |-> ((i_acc_p_re >>> i_angle_shift) >>> (ANGLE_IN_W - 1)) inside {'0, '1}
        && ((i_acc_p_im >>> i_angle_shift) >>> (ANGLE_IN_W - 1)) inside {'0, '1});

  a_recip_before_cordic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_valid |-> !recip_valid);
`endif

endmodule
