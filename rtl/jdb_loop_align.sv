// Window alignment steps of one channel and their bookkeeping. Each measurement from the
// discriminator issues the part of its offset not yet issued, tied to a window end a fixed
// number of symbols later, and the step is kept after it lands. The kept steps give the loop
// the alignment still in flight for the symbol it fits, and give pass 1 the jump that
// landed between its window and the previous pass 1's, so the prediction holds the drift only.
// Steps and totals are Q12.20 samples, and the prediction is in the fit's Q13.19.
module jdb_loop_align
  import jdb_pkg::*;
  import jdb_loop_pkg::*;
#(
    parameter int ALIGN_4K = 0,
    parameter int ALIGN_8K = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input fft_mode_e i_mode,
    input logic [PREFIX_W-1:0] i_prefix,
    input logic [PREFIX_W-1:0] i_backoff,
    input logic [PREFIX_W-1:0] i_rolloff,
    input logic i_fill,
    input logic i_busy,
    input logic i_window_end,
    input sym_num_t i_window_symbol,
    input logic i_align_valid,
    input sym_num_t i_align_symbol,
    input logic i_align_ok,
    input loop_word_t i_align_offset,
    input logic i_scan_clear,
    input logic i_scan_valid,
    input logic [ALIGN_PTR_W-1:0] i_scan_index,
    input sym_num_t i_scan_symbol,
    input logic i_scan_done,
    input logic i_p1_start,
    input sym_num_t i_p1_symbol,
    input loop_word_t i_pred_delay,
    output logic o_land,
    output loop_word_t o_land_amount,
    output loop_word_t o_landed,
    output loop_word_t o_p1_jump,
    output loop_word_t o_pred_delay,
    output loop_word_t o_total,
    output logic o_jump_valid,
    output sym_num_t o_jump_symbol
);

  // Dead band of 1/256 sample, whole steps above one sample and quarter steps below (Q12.20)
  localparam loop_word_t ALIGN_DEAD = 32'sh0000_1000;
  localparam loop_word_t ALIGN_FULL = 32'sh0010_0000;
  localparam int ALIGN_SHIFT = 2;

  // A late step delays the signal by running the resampler one input per output in the gap
  // after the window end, which takes two outputs per sample moved, so it is at most
  // L/2 - 32 samples and its outputs and the pacing end well before the next window. An
  // early step skips inputs and costs no outputs, so it is issued whole up to the skip word.
  localparam int LATE_SHIFT = ALIGN_FRAC - 1;
  localparam loop_word_t LATE_SPARE = 32'sh0200_0000;
  localparam loop_word_t EARLY_MAX = 32'sh7FF0_0000;

  typedef struct packed {
    logic valid;
    logic outside;
    sym_num_t target;
    loop_word_t amount;
    loop_word_t total;
  } align_t;

  // Measurement and issue
  loop_word_t late_max_r;
  loop_word_t margin;
  loop_word_t taper_margin;
  loop_word_t margin_r;
  loop_word_t early_margin_r;
  logic align_outside_r;
  logic align_take;
  logic align_req_r;
  loop_word_t align_offset_r;
  sym_num_t align_symbol_r;
  logic align_diff_r;
  loop_word_t align_remain_r;
  logic align_step_valid_r;
  loop_word_t align_step_r;
  sym_num_t align_target_r;
  logic align_write;
  sym_num_t align_target_final;
  loop_word_t align_issued_r;
  logic align_last_seen_r;
  sym_num_t align_last_target_r;
  logic window_seen_r;
  sym_num_t window_done_r;

  // Kept steps, packed so that they elaborate as registers rather than a memory with a
  // port for every access
  align_t [ALIGN_DEPTH-1:0] align_r;
  logic [ALIGN_PTR_W-1:0] align_wr_r;
  logic [ALIGN_PTR_W-1:0] align_land_r;
  logic [ALIGN_PTR_W:0] align_pending_r;
  logic align_land;
  sym_num_t align_head_target;
  loop_word_t align_head_amount;
  loop_word_t align_landed_total_r;

  // Steps in flight for the fitted symbol
  loop_word_t align_scan_amount;
  logic align_scan_in_flight;
  loop_word_t align_inflight_r;
  loop_word_t align_landed_r;

  // Jump in the prediction of the symbol a step lands on
  loop_word_t align_base_r;
  loop_word_t [ALIGN_DEPTH-1:0] entry_jump_r;
  loop_word_t [ALIGN_DEPTH-1:0] entry_pred_r;
  loop_word_t base_jump_r;
  loop_word_t base_pred_r;
  logic [ALIGN_DEPTH-1:0] p1_before;
  logic [ALIGN_DEPTH-1:0] p1_pick;
  loop_word_t p1_pred;
  loop_word_t p1_total;
  loop_word_t p1_jump;
  loop_word_t p1_landed_r;
  loop_word_t p1_jump_r;

  // Landing from outside the margin in FILL
  logic jump_valid_r;
  sym_num_t jump_symbol_r;

  // A measurement asks for the part of its offset that has not been issued yet. Offsets
  // above one sample are issued whole up to the step limit of their direction, smaller ones
  // a quarter at a time to average the measurement noise. No step is written while the loop
  // reads them.
  assign align_take  = i_align_valid && i_align_ok;
  assign align_write = align_step_valid_r && !i_window_end && !i_busy;

  // A target window that has already ended moves to the next one, so the landing still
  // depends only on the channel's own sample count
  always_comb begin
    align_target_final = align_target_r;
    if (window_seen_r && sym_reached(window_done_r, align_target_r)) begin
      align_target_final = window_done_r + 1'b1;
    end
  end

  // Late windows are clean up to the backoff, or one sample if that is larger. Early ones
  // keep the same margin, or the last sixteenth of the roll-off taper if that is larger,
  // which stays clean even when the echoes fill the prefix less roll-off and backoff.
  assign margin = (i_backoff == '0) ? ALIGN_FULL : loop_word_t'(i_backoff) <<< ALIGN_FRAC;
  assign taper_margin = loop_word_t'(i_rolloff) <<< (ALIGN_FRAC - 4);

  always_ff @(posedge i_clk) begin
    late_max_r <= (loop_word_t'(i_prefix) <<< LATE_SHIFT) - LATE_SPARE;
    margin_r <= margin;
    early_margin_r <= (taper_margin > margin) ? taper_margin : margin;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      align_req_r <= 1'b0;
      align_diff_r <= 1'b0;
      align_step_valid_r <= 1'b0;
      align_issued_r <= '0;
      align_last_seen_r <= 1'b0;
      align_last_target_r <= '0;
      window_seen_r <= 1'b0;
      window_done_r <= '0;
      align_symbol_r <= '0;
      align_target_r <= '0;
      align_outside_r <= 1'b0;
    end else begin
      if (i_window_end) begin
        window_seen_r <= 1'b1;
        window_done_r <= i_window_symbol;
      end

      // Measurement
      if (align_take) begin
        align_req_r <= 1'b1;
        align_offset_r <= i_align_offset;
        align_symbol_r <= i_align_symbol;
      end else if (!align_diff_r && !align_step_valid_r) begin
        align_req_r <= 1'b0;
      end

      // Remainder against the total issued
      align_diff_r <= align_req_r && !align_take && !align_diff_r && !align_step_valid_r;
      if (align_req_r && !align_diff_r && !align_step_valid_r) begin
        align_remain_r <= sat_sub(align_offset_r, align_issued_r);
        align_target_r <= align_symbol_r + sym_num_t'((i_mode == FFT_8K) ? ALIGN_8K : ALIGN_4K);
      end

      // Step and target
      if (align_diff_r) begin
        align_step_valid_r <= (align_remain_r > ALIGN_DEAD) || (align_remain_r < -ALIGN_DEAD);
        align_outside_r <= (align_remain_r > margin_r) || (align_remain_r < -early_margin_r);
        if (align_remain_r > late_max_r) begin
          align_step_r <= late_max_r;
        end else if (align_remain_r < -EARLY_MAX) begin
          align_step_r <= -EARLY_MAX;
        end else if ((align_remain_r > ALIGN_FULL) || (align_remain_r < -ALIGN_FULL)) begin
          align_step_r <= align_remain_r;
        end else begin
          align_step_r <= align_remain_r >>> ALIGN_SHIFT;
        end
        // Symbol numbers run on through a relock, so only a step issued since the clear
        // bounds the target
        if (align_last_seen_r && !sym_reached(align_target_r, align_last_target_r + 1'b1)) begin
          align_target_r <= align_last_target_r + 1'b1;
        end
      end

      // Issue
      if (align_write) begin
        align_step_valid_r <= 1'b0;
        align_issued_r <= sat_add(align_issued_r, align_step_r);
        align_last_seen_r <= 1'b1;
        align_last_target_r <= align_target_final;
      end
    end
  end

  // Issued steps, kept after they land for the fits that follow
  assign align_head_target = align_r[align_land_r].target;
  assign align_head_amount = align_r[align_land_r].amount;
  assign align_land = (align_pending_r != '0) && i_window_end
      && sym_reached(i_window_symbol, align_head_target);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      align_wr_r <= '0;
      align_land_r <= '0;
      align_pending_r <= '0;
      align_landed_total_r <= '0;
      align_base_r <= '0;
      for (int i = 0; i < ALIGN_DEPTH; i++) begin
        align_r[i].valid <= 1'b0;
      end
    end else begin
      if (align_write) begin
        align_wr_r <= align_wr_r + 1'b1;
        align_r[align_wr_r].valid <= 1'b1;
        align_r[align_wr_r].outside <= align_outside_r;
        align_r[align_wr_r].target <= align_target_final;
        align_r[align_wr_r].amount <= align_step_r;
        align_r[align_wr_r].total <= sat_add(align_issued_r, align_step_r);
        if (align_r[align_wr_r].valid) begin
          align_base_r <= align_r[align_wr_r].total;
        end
      end
      if (align_land) begin
        align_land_r <= align_land_r + 1'b1;
        align_landed_total_r <= sat_add(align_landed_total_r, align_head_amount);
      end
      align_pending_r <= align_pending_r + (ALIGN_PTR_W + 1)'(align_write)
          - (ALIGN_PTR_W + 1)'(align_land);
    end
  end

  // The loop scans every kept step while it takes its own corrections in flight off the
  // fit, and the steps not yet landed for the fitted symbol come off the total issued
  assign align_scan_amount = align_r[i_scan_index].amount;
  assign align_scan_in_flight = align_r[i_scan_index].valid
      && sym_reached(align_r[i_scan_index].target, i_scan_symbol);

  always_ff @(posedge i_clk) begin
    if (i_scan_clear) begin
      align_inflight_r <= '0;
    end else if (i_scan_valid && align_scan_in_flight) begin
      align_inflight_r <= sat_add(align_inflight_r, align_scan_amount);
    end
    if (i_scan_done) begin
      align_landed_r <= sat_sub(align_issued_r, align_inflight_r);
    end
  end

  // The remainder a step was issued from is how far the windows sat from the target just
  // before it lands, because every earlier step has landed by then. Beyond a margin the
  // windows may have taken in intersymbol interference, and the store entries written from
  // them must go, so such a landing in FILL restarts the estimator from the next symbol.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      jump_valid_r  <= 1'b0;
      jump_symbol_r <= '0;
    end else if (align_land && i_fill && align_r[align_land_r].outside) begin
      jump_valid_r  <= 1'b1;
      jump_symbol_r <= i_window_symbol + 1'b1;
    end
  end

  // Prediction for pass 1. The kept steps are in target order, so the newest with a target
  // before this symbol gives the total landed ahead of its window, and the steps that land
  // after an older symbol's window but before its pass (a cut frame, an output stall) all
  // count. The predictions for every choice are ready in registers, so a pass 1 only adds a
  // 16-bit compare and a mux ahead of the fit's first adder.
  always_comb begin
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_before[i] = align_r[i].valid && !sym_reached(align_r[i].target, i_p1_symbol);
    end
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_pick[i] = p1_before[i] && ((ALIGN_PTR_W'(i + 1) == align_wr_r)
          || !p1_before[(i+1)%ALIGN_DEPTH]);
    end
    p1_pred  = (p1_pick == '0) ? base_pred_r : '0;
    p1_total = (p1_pick == '0) ? align_base_r : '0;
    p1_jump  = (p1_pick == '0) ? base_jump_r : '0;
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_pred  = p1_pred | (p1_pick[i] ? entry_pred_r[i] : '0);
      p1_total = p1_total | (p1_pick[i] ? align_r[i].total : '0);
      p1_jump  = p1_jump | (p1_pick[i] ? entry_jump_r[i] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p1_landed_r <= '0;
      p1_jump_r   <= '0;
    end else if (i_p1_start) begin
      p1_landed_r <= p1_total;
      p1_jump_r   <= p1_jump;
    end
  end

  // The jumps go to the prediction in the fit's Q13.19, which wraps at 8,192 samples
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      entry_jump_r[i] <= sat_sub(align_r[i].total, p1_landed_r);
      entry_pred_r[i] <= i_pred_delay - (entry_jump_r[i] >>> (ALIGN_FRAC - DELAY_FRAC));
    end
    base_jump_r <= sat_sub(align_base_r, p1_landed_r);
    base_pred_r <= i_pred_delay - (base_jump_r >>> (ALIGN_FRAC - DELAY_FRAC));
  end

  assign o_land = align_land;
  assign o_land_amount = align_head_amount;
  assign o_landed = align_landed_r;
  assign o_p1_jump = p1_jump_r;
  assign o_pred_delay = p1_pred;
  assign o_total = align_landed_total_r;
  assign o_jump_valid = jump_valid_r;
  assign o_jump_symbol = jump_symbol_r;

`ifndef SYNTHESIS
  // A landed step is within the limit of its direction
  a_land_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_land |-> (align_head_amount <= late_max_r) && (align_head_amount >= -EARLY_MAX));

  // A step that has not landed is never overwritten
  a_align_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_write |-> (align_pending_r < (ALIGN_PTR_W + 1)'(ALIGN_DEPTH)) || align_land);

  // Targets increase, so the kept steps stay in target order and one lands per window end
  a_target_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_write && align_last_seen_r
      |-> sym_reached(align_target_final, align_last_target_r + 1'b1));
`endif

endmodule
