// Refine pass of the acquisition: boundary from the running maximum of the score per segment.
// The first segment is one symbol long, and each later one spans the expected next peak. A
// peak within REFINE_TOL of its expected place is consistent and moves the estimate halfway
// towards itself, and P and R are summed over the run of consistent peaks for the report.
module jdb_acq_refine
  import jdb_pkg::*;
#(
    parameter int REFINE_TOL = 32,
    parameter int SUM_W = 26,
    parameter int SUM_SCALE_W = 4,
    parameter int SQ_W = 32,
    parameter int HITS_W = 4,
    parameter int ANGLE_HEAD = 2,
    localparam int ACC_W = SUM_W + HITS_W,
    localparam int SHIFT_W = SUM_SCALE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input fft_mode_e i_mode,
    input logic [PREFIX_W-1:0] i_prefix,
    input logic [PREFIX_W-1:0] i_rolloff,
    input logic [3:0] i_confirm,
    input logic i_blind_found,
    input logic i_valid,
    input sample_count_t i_count,
    input logic i_full,
    input logic i_qual,
    input logic i_strong,
    input logic signed [SQ_W:0] i_score,
    input logic signed [SUM_W-1:0] i_p_re,
    input logic signed [SUM_W-1:0] i_p_im,
    input logic [SUM_W-1:0] i_energy,
    input logic [SUM_SCALE_W-1:0] i_scale,
    output logic o_fail,
    output logic o_accept,
    output sample_count_t o_ref_count,
    output logic signed [ACC_W-1:0] o_acc_p_re,
    output logic signed [ACC_W-1:0] o_acc_p_im,
    output logic [ACC_W-1:0] o_acc_energy,
    output logic [SHIFT_W-1:0] o_angle_shift
);

  localparam int PERIOD_W = IDX_W + 1;

  typedef enum logic [2:0] {
    EVAL_IDLE    = 3'd0,
    EVAL_OFFSET  = 3'd1,
    EVAL_DEVIATE = 3'd2,
    EVAL_CHECK   = 3'd3,
    EVAL_NEXT    = 3'd4
  } eval_state_e;

  // Segments
  logic [PERIOD_W-1:0] period_r;
  sample_count_t early_tol_r;
  sample_count_t span_r;
  sample_count_t seg_lead_r;
  sample_count_t seg_lag_r;
  logic fresh_r;
  logic seg_open_r;
  logic seg_end_valid_r;
  logic seg_wait_r;
  sample_count_t seg_start_r;
  sample_count_t seg_end_r;
  sample_count_t seg_ahead;
  logic seg_in;
  logic seg_last;

  // Running maximum
  logic best_any_r;
  logic signed [SQ_W:0] best_score_r;
  sample_count_t best_count_r;
  logic signed [SUM_W-1:0] best_p_re_r;
  logic signed [SUM_W-1:0] best_p_im_r;
  logic [SUM_W-1:0] best_energy_r;
  logic [SUM_SCALE_W-1:0] best_scale_r;
  logic take_best;

  // Peak evaluation
  eval_state_e eval_r;
  logic peak_qual_r;
  sample_count_t peak_count_r;
  logic signed [SUM_W-1:0] peak_p_re_r;
  logic signed [SUM_W-1:0] peak_p_im_r;
  logic [SUM_W-1:0] peak_energy_r;
  logic [SUM_SCALE_W-1:0] peak_scale_r;
  sample_count_t ref_count_r;
  sample_count_t peak_offset_r;
  sample_count_t deviation_r;
  logic [HITS_W-1:0] hits_r;
  logic [HITS_W-1:0] confirm_need;
  logic consistent;

  // Sums over consistent peaks
  logic signed [ACC_W-1:0] acc_p_re_r;
  logic signed [ACC_W-1:0] acc_p_im_r;
  logic [ACC_W-1:0] acc_energy_r;
  logic [HITS_W-1:0] acc_count;
  logic [SHIFT_W-1:0] angle_shift;
  logic [SHIFT_W-1:0] angle_shift_r;

  always_ff @(posedge i_clk) begin
    period_r <= ((i_mode == FFT_8K) ? PERIOD_W'(N_MAX) : PERIOD_W'(N_MIN)) + PERIOD_W'(i_prefix);
    early_tol_r <= sample_count_t'(REFINE_TOL) + sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    span_r <= early_tol_r + sample_count_t'(REFINE_TOL);
    seg_lead_r <= sample_count_t'(period_r) - span_r;
    seg_lag_r <= sample_count_t'(period_r) + sample_count_t'(REFINE_TOL);
  end

  // Segment membership
  // The score |P|^2 - R^2 is flat in the sample energy, which |P| alone is not, so short
  // windows still peak at the end of the clean prefix. Only samples with |P|/R of at least
  // 0.71 compete, because the score of plain data is near zero wherever the sample energy
  // dips, as inside a tapered prefix, and would beat a true peak there.
  // Later segments run from REFINE_TOL beyond the early tolerance before the next expected
  // peak to REFINE_TOL after it, because the peak slides early far more than late. A segment
  // that started right after the last peak would see its falling edge, which can outscore a
  // noisy next peak.
  assign seg_ahead = i_count - seg_start_r;
  assign seg_in = i_valid && i_full && fresh_r
      && (!seg_open_r || seg_end_valid_r || (seg_wait_r && !seg_ahead[COUNT_W-1]));
  assign seg_last = seg_in && seg_open_r && (i_count == seg_end_r);
  assign take_best = i_qual && i_strong && (!best_any_r || (i_score > best_score_r));

  // Samples summed before the restart drain first, so a segment opens only after a sample
  // of the new, still partial window has passed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      fresh_r <= 1'b0;
      seg_open_r <= 1'b0;
      seg_end_valid_r <= 1'b0;
      seg_wait_r <= 1'b0;
      best_any_r <= 1'b0;
    end else begin
      if (i_valid && !i_full) begin
        fresh_r <= 1'b1;
      end
      if (seg_in) begin
        seg_open_r <= 1'b1;
        seg_end_valid_r <= !seg_last;
        seg_wait_r <= 1'b0;
        if (seg_last) begin
          best_any_r <= 1'b0;
        end else if (take_best) begin
          best_any_r <= 1'b1;
        end
      end
      if (eval_r == EVAL_NEXT) begin
        seg_wait_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active && seg_in && !seg_open_r) begin
      seg_end_r <= i_count + sample_count_t'(period_r) - 1'b1;
    end else if (eval_r == EVAL_NEXT) begin
      seg_start_r <= ref_count_r + seg_lead_r;
      seg_end_r   <= ref_count_r + seg_lag_r;
    end
    if (seg_in && take_best) begin
      best_score_r  <= i_score;
      best_count_r  <= i_count;
      best_p_re_r   <= i_p_re;
      best_p_im_r   <= i_p_im;
      best_energy_r <= i_energy;
      best_scale_r  <= i_scale;
    end
  end

  // Confirmations
  // A blind hit already saw two runs one symbol apart, so it stands for the first of the
  // confirmations.
  always_comb begin
    if (i_confirm <= 4'd1) begin
      confirm_need = HITS_W'(1);
    end else if (i_blind_found) begin
      confirm_need = HITS_W'(i_confirm - 1'b1);
    end else begin
      confirm_need = HITS_W'(i_confirm);
    end
  end

  // A peak may come early by REFINE_TOL plus an eighth of the roll-off, since a long taper
  // flattens the early side of the score, and late by REFINE_TOL
  assign consistent = (hits_r != '0) && (deviation_r + early_tol_r <= span_r);
  assign o_fail = (eval_r == EVAL_CHECK) && !peak_qual_r;
  assign o_accept = (eval_r == EVAL_CHECK) && peak_qual_r
      && ((hits_r + 1'b1) >= confirm_need) && (consistent || (hits_r == '0));

  // Evaluation steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      eval_r <= EVAL_IDLE;
      hits_r <= '0;
    end else begin
      case (eval_r)
        EVAL_IDLE: begin
          if (seg_last) begin
            eval_r <= EVAL_OFFSET;
          end
        end
        EVAL_OFFSET: begin
          eval_r <= EVAL_DEVIATE;
        end
        EVAL_DEVIATE: begin
          eval_r <= EVAL_CHECK;
        end
        EVAL_CHECK: begin
          eval_r <= EVAL_NEXT;
          if (consistent) begin
            hits_r <= hits_r + 1'b1;
          end else begin
            hits_r <= HITS_W'(1);
          end
        end
        EVAL_NEXT: begin
          eval_r <= EVAL_IDLE;
        end
        default: begin
          eval_r <= EVAL_IDLE;
        end
      endcase
    end
  end

  // Segment peak and estimate
  always_ff @(posedge i_clk) begin
    if (seg_last) begin
      peak_qual_r   <= take_best || best_any_r;
      peak_count_r  <= take_best ? i_count : best_count_r;
      peak_p_re_r   <= take_best ? i_p_re : best_p_re_r;
      peak_p_im_r   <= take_best ? i_p_im : best_p_im_r;
      peak_energy_r <= take_best ? i_energy : best_energy_r;
      peak_scale_r  <= take_best ? i_scale : best_scale_r;
    end
    if (eval_r == EVAL_OFFSET) begin
      peak_offset_r <= peak_count_r - ref_count_r;
    end
    if (eval_r == EVAL_DEVIATE) begin
      deviation_r <= peak_offset_r - sample_count_t'(period_r);
    end
    // A consistent peak moves the estimate halfway from the last one, one period on, so the
    // jitter of single peaks averages out of the boundary
    if (eval_r == EVAL_CHECK) begin
      ref_count_r <= consistent ? peak_count_r - sample_count_t'($signed(deviation_r) >>> 1) :
          peak_count_r;
    end
  end

  // Sums of P and R over the consistent peaks
  // The angle of one peak is too noisy when the roll-off leaves a short window, so we add
  // P and R over the run of consistent peaks and report the angle and ratio of the sums.
  assign acc_count = consistent ? hits_r + 1'b1 : HITS_W'(1);

  always_comb begin
    angle_shift = SHIFT_W'(peak_scale_r) - SHIFT_W'(ANGLE_HEAD);
    for (int b = 0; b < HITS_W; b++) begin
      if (acc_count > HITS_W'(1 << b)) begin
        angle_shift = SHIFT_W'(peak_scale_r) - SHIFT_W'(ANGLE_HEAD) + SHIFT_W'(b + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_r == EVAL_CHECK) begin
      acc_p_re_r <= (consistent ? acc_p_re_r : '0) + ACC_W'(peak_p_re_r);
      acc_p_im_r <= (consistent ? acc_p_im_r : '0) + ACC_W'(peak_p_im_r);
      acc_energy_r <= (consistent ? acc_energy_r : '0) + ACC_W'(peak_energy_r);
      angle_shift_r <= angle_shift;
    end
  end

  assign o_ref_count = ref_count_r;
  assign o_acc_p_re = acc_p_re_r;
  assign o_acc_p_im = acc_p_im_r;
  assign o_acc_energy = acc_energy_r;
  assign o_angle_shift = angle_shift_r;

  // The early tolerance takes an eighth of the roll-off
  logic unused_ok;
  assign unused_ok = &{1'b0, i_rolloff[2:0]};

`ifndef SYNTHESIS
  a_decide_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fail && o_accept));

  a_segment_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_last |-> eval_r == EVAL_IDLE);
`endif

endmodule
