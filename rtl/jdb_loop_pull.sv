// Timing pull-in decisions of one channel. In the acquisition gear the first usable fit after
// lock sets the step from its drift, and the second refines it to the mean of the two drifts.
// In the tracking gear a drift well beyond the noise means the clock has stepped, so that fit
// catches up at once, the next adds the remainder and, with a lead of two or more, the one
// after moves the step to the mean of the last two drifts. The first fit whose window follows
// the mean's landing then trims the step by its own drift. Each of them also places the
// windows, and the fits whose windows still precede a landing make no timing update.
module jdb_loop_pull
  import jdb_pkg::*;
  import jdb_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,
    input logic i_acq_found,
    input logic [LENGTH_W-1:0] i_length,
    input logic [LEAD_W-1:0] i_lead,
    input logic i_gear,
    input logic i_fit_take,
    input loop_word_t i_drift,
    input logic i_drift_single,
    input logic i_drift_valid,
    input logic i_update_end,
    input sym_num_t i_apply_symbol,
    output logic [RECIP_W-1:0] o_recip,
    output logic o_pull,
    output logic o_refine,
    output logic o_repull,
    output logic o_remain,
    output logic o_average,
    output logic o_trim,
    output logic o_quiet,
    output logic o_hold,
    output logic o_pulled,
    output sym_num_t o_pull_symbol
);

  localparam int RECIP_SHIFT = 32;
  localparam int DIV_COUNT_W = $clog2(RECIP_SHIFT + 2);

  // Catch up in the tracking gear on a drift of more than 1/16 sample per symbol (6.8 ppm
  // at 8K with the 1,024 prefix), then not again for REPULL_HOLD fits
  localparam loop_word_t REPULL_DRIFT = 32'sh0010_0000;
  localparam int REPULL_HOLD = 8;
  localparam int HOLD_W = $clog2(REPULL_HOLD + 1);

  // Reciprocal
  logic [LENGTH_W-1:0] rem_r;
  logic [LENGTH_W:0] rem_shift;
  logic [LENGTH_W+1:0] rem_diff;
  logic [RECIP_W-1:0] recip_r;
  logic [DIV_COUNT_W-1:0] div_count_r;

  // Pull decisions
  logic pull_now_r;
  logic pulled_r;
  logic refine_now_r;
  logic refined_r;
  sym_num_t pull_symbol_r;
  logic repull_over;
  logic repull_now_r;
  logic remain_next_r;
  logic remain_now_r;
  logic after_catch_r;
  logic average_next_r;
  logic average_now_r;
  logic remain_skip;
  logic average_ok;
  sym_num_t average_limit_r;
  logic trim_next_r;
  logic trim_due;
  logic trim_now_r;
  logic trim_drop_r;
  sym_num_t trim_limit_r;
  logic [LEAD_W-1:0] quiet_count_r;
  logic quiet_now_r;
  logic [HOLD_W-1:0] repull_hold_r;

  // Reciprocal of the symbol length, 2^32 / (N + L), by restoring division one bit per cycle.
  // The dividend's single one enters on the first step. The division restarts with every
  // acquisition result and ends long before the first fit.
  assign rem_shift = {rem_r, div_count_r == DIV_COUNT_W'(RECIP_SHIFT + 1)};
  assign rem_diff  = {1'b0, rem_shift} - {2'b0, i_length};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_acq_found) begin
      div_count_r <= DIV_COUNT_W'(RECIP_SHIFT + 1);
      rem_r <= '0;
      recip_r <= '0;
    end else if (div_count_r != '0) begin
      div_count_r <= div_count_r - 1'b1;
      if (rem_diff[LENGTH_W+1]) begin
        rem_r   <= rem_shift[LENGTH_W-1:0];
        recip_r <= {recip_r[RECIP_W-2:0], 1'b0};
      end else begin
        rem_r   <= rem_diff[LENGTH_W-1:0];
        recip_r <= {recip_r[RECIP_W-2:0], 1'b1};
      end
    end
  end

  // Every flag names the update under way, from its drift to its last step. No catch-up
  // starts while a sequence is under way, whose fits still see the old rate. A fit after a
  // symbol without a pass carries the drift of several symbols and never starts one either.
  assign repull_over = i_gear && i_drift_single && (repull_hold_r == '0) && !remain_next_r
      && !average_next_r && !trim_next_r && (quiet_count_r == '0)
      && ((i_drift > REPULL_DRIFT) || (i_drift < -REPULL_DRIFT));

  // The catch-up's remainder needs a drift over one symbol, and its mean one whose windows
  // also precede the catch-up's landing. A fit that fails this is quiet in their place.
  assign remain_skip = remain_next_r && after_catch_r && !i_drift_single;
  assign average_ok = i_drift_single && sym_reached(average_limit_r, i_apply_symbol);

  // The trim's drift spans one symbol, and its window follows the mean's landing. The
  // drifts of the catch-up read a few thousandths of a sample off while their windows ran
  // at the old step, and the trim takes what that left.
  assign trim_due = trim_next_r && (quiet_count_r == '0)
      && sym_reached(i_apply_symbol, trim_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_locked) begin
      pull_now_r <= 1'b0;
      pulled_r <= 1'b0;
      refine_now_r <= 1'b0;
      refined_r <= 1'b0;
      repull_now_r <= 1'b0;
      remain_next_r <= 1'b0;
      remain_now_r <= 1'b0;
      after_catch_r <= 1'b0;
      average_next_r <= 1'b0;
      average_now_r <= 1'b0;
      trim_next_r <= 1'b0;
      trim_now_r <= 1'b0;
      trim_drop_r <= 1'b0;
      quiet_count_r <= '0;
      quiet_now_r <= 1'b0;
      repull_hold_r <= '0;
    end else begin
      if (i_fit_take) begin
        pull_now_r <= !i_gear && !pulled_r;
        refine_now_r <= !i_gear && pulled_r && !refined_r;
        repull_now_r <= 1'b0;
        remain_now_r <= 1'b0;
        average_now_r <= 1'b0;
        trim_now_r <= 1'b0;
        trim_drop_r <= 1'b0;
        quiet_now_r <= 1'b0;
        if (repull_hold_r != '0) begin
          repull_hold_r <= repull_hold_r - 1'b1;
        end
      end

      // Catch-up, remainder, mean, trim or a quiet fit
      if (i_drift_valid) begin
        repull_now_r  <= repull_over;
        remain_now_r  <= remain_next_r && !remain_skip;
        average_now_r <= average_next_r && average_ok;
        trim_now_r    <= trim_due && i_drift_single;
        trim_drop_r   <= trim_due && !i_drift_single;
        quiet_now_r   <= (quiet_count_r != '0) || remain_skip || (average_next_r && !average_ok);
      end

      if (i_update_end) begin
        if (pull_now_r) begin
          pulled_r <= 1'b1;
        end
        if (refine_now_r) begin
          refined_r <= 1'b1;
        end
        if (repull_now_r) begin
          repull_hold_r <= HOLD_W'(REPULL_HOLD);
        end
        if (repull_now_r || pull_now_r) begin
          remain_next_r <= 1'b1;
          after_catch_r <= repull_now_r;
        end

        if (remain_now_r) begin
          remain_next_r <= 1'b0;
          if (after_catch_r && (i_lead >= LEAD_W'(2))) begin
            average_next_r <= 1'b1;
          end else begin
            quiet_count_r <= (i_lead == '0) ? '0 : i_lead - 1'b1;
          end
        end
        if (quiet_now_r) begin
          quiet_count_r <= quiet_count_r - 1'b1;
        end

        // The mean, or a quiet fit in its place or in the remainder's
        if (average_next_r) begin
          average_next_r <= 1'b0;
          quiet_count_r  <= i_lead - LEAD_W'(2);
          trim_next_r    <= average_now_r;
        end
        if (remain_next_r && !remain_now_r) begin
          remain_next_r <= 1'b0;
          quiet_count_r <= (i_lead == '0) ? '0 : i_lead - 1'b1;
        end

        // Trim, then quiet fits up to its landing
        if (trim_now_r || trim_drop_r) begin
          trim_next_r <= 1'b0;
        end
        if (trim_now_r) begin
          quiet_count_r <= i_lead;
        end
      end
    end
  end

  // Bound on i_apply_symbol for the mean: its fit must not come after the catch-up's target
  always_ff @(posedge i_clk) begin
    if (i_update_end && repull_now_r) begin
      average_limit_r <= i_apply_symbol + sym_num_t'(i_lead);
    end
  end

  // Bound on i_apply_symbol for the trim, one window past the mean's landing
  always_ff @(posedge i_clk) begin
    if (i_update_end && average_now_r) begin
      trim_limit_r <= i_apply_symbol + sym_num_t'(i_lead) + 1'b1;
    end
  end

  // The pulled symbol is kept when lock drops, because the loop forms its restart symbol
  // from it in every cycle, not only while the step is pulled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pull_symbol_r <= '0;
    end else if (i_locked && i_update_end && pull_now_r) begin
      pull_symbol_r <= i_apply_symbol;
    end
  end

  assign o_recip = recip_r;
  assign o_pull = pull_now_r;
  assign o_refine = refine_now_r;
  assign o_repull = repull_now_r;
  assign o_remain = remain_now_r;
  assign o_average = average_now_r;
  assign o_trim = trim_now_r;
  assign o_quiet = quiet_now_r;
  assign o_hold = (repull_hold_r != '0);
  assign o_pulled = pulled_r;
  assign o_pull_symbol = pull_symbol_r;

`ifndef SYNTHESIS
  a_recip_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fit_take |-> div_count_r == '0);

  // A catch-up never overlaps its own remainder, mean or quiet fits
  a_catch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      repull_now_r |-> !remain_now_r && !average_now_r && !quiet_now_r);

  a_remain_not_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(remain_now_r && quiet_now_r));

  a_average_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      average_now_r |-> !remain_now_r && !quiet_now_r && (i_lead >= LEAD_W'(2)));

  a_trim_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_now_r |-> !repull_now_r && !remain_now_r && !average_now_r && !quiet_now_r);
`endif

endmodule
