// Pipelined complex multiplier with optional conjugate, rounding and saturation
module jdb_cmult #(
    parameter int A_W = 18,
    parameter int B_W = 18,
    parameter int OUT_W = 18,
    parameter int SHIFT = 17,
    localparam int LATENCY = 3
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic                    i_conj_b,
    input  logic signed [  A_W-1:0] i_a_re,
    input  logic signed [  A_W-1:0] i_a_im,
    input  logic signed [  B_W-1:0] i_b_re,
    input  logic signed [  B_W-1:0] i_b_im,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int PROD_W = A_W + B_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int HEAD_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = (SHIFT > 0) ? SUM_W'(1) <<< (SHIFT - 1) : '0;
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic [LATENCY-1:0] valid_r;
  logic signed [PROD_W-1:0] rr_r;
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] ir_r;
  logic signed [PROD_W-1:0] ri_r;
  logic conj_r;
  // The fraction bits drop out in the output shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [HEAD_W-1:0] head_re;
  logic signed [HEAD_W-1:0] head_im;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Partial products
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rr_r   <= i_a_re * i_b_re;
      ii_r   <= i_a_im * i_b_im;
      ir_r   <= i_a_im * i_b_re;
      ri_r   <= i_a_re * i_b_im;
      conj_r <= i_conj_b;
    end
  end

  // Sums with the rounding constant folded in
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      if (conj_r) begin
        sum_re_r <= SUM_W'(rr_r) + SUM_W'(ii_r) + ROUND;
        sum_im_r <= SUM_W'(ir_r) - SUM_W'(ri_r) + ROUND;
      end else begin
        sum_re_r <= SUM_W'(rr_r) - SUM_W'(ii_r) + ROUND;
        sum_im_r <= SUM_W'(ir_r) + SUM_W'(ri_r) + ROUND;
      end
    end
  end

  // Shift and saturate
  assign head_re = sum_re_r[SUM_W-1:SHIFT];
  assign head_im = sum_im_r[SUM_W-1:SHIFT];

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      o_re <= saturate(head_re);
      o_im <= saturate(head_im);
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [HEAD_W-1:0] value);
    if (HEAD_W <= OUT_W) begin
      return OUT_W'(value);
    end else if (value > HEAD_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (value < HEAD_W'(OUT_MIN)) begin
      return OUT_MIN;
    end else begin
      return OUT_W'(value);
    end
  endfunction

  if (SHIFT < 1 || SHIFT >= SUM_W) begin : g_bad_shift
    $error("jdb_cmult: SHIFT out of range");
  end

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  a_no_extra_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LATENCY));
`endif

endmodule
