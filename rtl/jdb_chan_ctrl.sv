// Channel control: the channel's own reset, its state, epoch and estimator sweep request.
// The channel reset is the registered AND of the global reset, the port reset and the
// register bit, so the sample input opens in the second cycle after the last reset cycle.
// The global reset also reaches the datapath directly, so it clears in the same cycles as
// the rest of the design.
// The state machine walks SEARCH, COARSE, PILOT_LOCK, FILL and TRACK, and any return to
// SEARCH bumps the epoch and asks for a sweep. FILL lasts a pattern period past the
// scattered-pilot phase, and longer if the pulled-in resampler step or an alignment step
// that restarts the estimator landed late.
module jdb_chan_ctrl
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst_n,
    input logic i_reg_chan_rst,
    input logic i_enable,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_acq_found,
    input logic i_acq_mismatch,
    input logic i_lock,
    input logic i_sp_phase_valid,
    input logic i_restart_valid,
    input sym_num_t i_restart_symbol,
    input logic i_loss,
    input logic i_mode_change,
    input logic i_p2_done,
    input frame_tag_t i_p2_tag,
    input logic i_pass_busy,
    input logic i_sweep_busy,
    output logic o_rst_n,
    output logic o_sample_ready,
    output chan_state_e o_state,
    output logic [EPOCH_W-1:0] o_epoch,
    output logic o_sweep,
    output logic o_lock_event,
    output logic o_loss_event
);

  localparam int FILL_W = 10;

  // FILL waits for a full pattern period of symbols from the restart symbol, the first
  // after both the pulled step and the last alignment step that restarted the estimator
  // (one from windows that may carry intersymbol interference), but ends once the
  // next symbol lies this far past one period after the epoch's first symbol. With the
  // search inside its 5-symbol budget and about 2.2 symbols from a window to its first
  // output beat, the first output then stays within one period plus 16 symbols of the start.
  localparam int STEP_WAIT_LIMIT = 7;

  // Channel reset
  logic reset_cause;
  logic rst_n_r;
  logic rst_n;

  assign reset_cause = !i_rst_n || !i_chan_rst_n || i_reg_chan_rst;

  always_ff @(posedge i_clk) begin
    rst_n_r <= !reset_cause;
  end

  // The global reset also clears the datapath directly. The map sweep, the FFT scheduler and
  // the register block run again in the cycle after a one-cycle global reset, and the
  // registered reset alone would leave the datapath on its old state in that cycle. The
  // sample input follows the registered reset alone.
  assign rst_n = rst_n_r && i_rst_n;

  assign o_rst_n = rst_n;
  assign o_sample_ready = rst_n_r;

  // A channel reset counts in the epoch from its first cycle, so the new value can be read
  // as soon as the reset ends
  logic reset_start;

  assign reset_start = reset_cause && rst_n_r && i_rst_n;

  // State machine
  chan_state_e state_r;
  chan_state_e state_nxt;
  logic [FILL_W-1:0] fill_count_r;
  logic [FILL_W-1:0] fill_count_nxt;
  logic [FILL_W-1:0] settled_count_r;
  logic [FILL_W-1:0] settled_count_nxt;
  logic [FILL_W-1:0] epoch_count_r;
  logic [FILL_W-1:0] epoch_count_nxt;
  logic phase_found_r;
  logic phase_found_nxt;
  sym_num_t restart_symbol_r;
  logic restart_valid_r;
  logic restart_move_r;
  logic landed_r;
  logic [FILL_W-1:0] wait_limit_r;
  logic wait_over_r;
  logic fill_done;
  logic current_done;
  logic locked;
  logic leave;
  logic lock_event;
  logic loss_event;
  logic [FILL_W-1:0] done_period;

  assign current_done = i_p2_done && (i_p2_tag.epoch == o_epoch);
  assign locked = (state_r == CH_PILOT_LOCK) || (state_r == CH_FILL) || (state_r == CH_TRACK);
  assign done_period = FILL_W'(i_bank_cfg[i_p2_tag.cfg_bank].sp_period);

  always_comb begin
    state_nxt = state_r;
    fill_count_nxt = fill_count_r;
    settled_count_nxt = settled_count_r;
    epoch_count_nxt = epoch_count_r;
    phase_found_nxt = phase_found_r;
    fill_done = 1'b0;
    leave = 1'b0;
    lock_event = 1'b0;
    loss_event = 1'b0;

    // Symbols of the epoch, saturating
    if (current_done && (epoch_count_r != '1)) begin
      epoch_count_nxt = epoch_count_r + 1'b1;
    end

    unique case (state_r)
      CH_SEARCH: begin
        if (i_enable && i_acq_found && !i_acq_mismatch) begin
          state_nxt = CH_COARSE;
          epoch_count_nxt = '0;
        end
      end

      CH_COARSE: begin
        if (current_done) begin
          state_nxt = CH_PILOT_LOCK;
        end
      end

      CH_PILOT_LOCK: begin
        if (i_lock) begin
          state_nxt = CH_FILL;
          fill_count_nxt = '0;
          settled_count_nxt = '0;
          phase_found_nxt = 1'b0;
          lock_event = 1'b1;
        end
      end

      CH_FILL: begin
        if (i_sp_phase_valid && !phase_found_r) begin
          phase_found_nxt = 1'b1;
        end else if (phase_found_r && current_done) begin
          fill_count_nxt = fill_count_r + 1'b1;
          if (landed_r) begin
            settled_count_nxt = settled_count_r + 1'b1;
          end
          if (restart_move_r) begin
            settled_count_nxt = '0;
          end
          fill_done = (fill_count_nxt >= done_period)
              && ((settled_count_nxt >= done_period) || wait_over_r);
          if (fill_done) begin
            state_nxt = CH_TRACK;
          end
        end else if (restart_move_r) begin
          settled_count_nxt = '0;
        end
      end

      CH_TRACK: begin
      end

      default: begin
        state_nxt = CH_SEARCH;
      end
    endcase

    // Leaving lock
    if (state_r != CH_SEARCH) begin
      if (!i_enable) begin
        leave = 1'b1;
      end else if (locked && (i_loss || i_mode_change)) begin
        leave = 1'b1;
        loss_event = 1'b1;
      end else if ((state_r == CH_COARSE) && (i_mode_change || i_loss)) begin
        leave = 1'b1;
      end
    end

    if (leave) begin
      state_nxt  = CH_SEARCH;
      lock_event = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      state_r <= CH_SEARCH;
      fill_count_r <= '0;
      settled_count_r <= '0;
      epoch_count_r <= '0;
      phase_found_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      fill_count_r <= fill_count_nxt;
      settled_count_r <= settled_count_nxt;
      epoch_count_r <= epoch_count_nxt;
      phase_found_r <= phase_found_nxt;
    end
  end

  // Landing and wait tests, registered to keep the symbol arithmetic out of the state
  // update. The tag settles thousands of cycles before the pass ends. A restart symbol
  // that moves drops the count, also of a pass that ends while landed_r still holds the
  // old answer.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      restart_symbol_r <= '0;
      restart_valid_r <= 1'b0;
      restart_move_r <= 1'b0;
      landed_r <= 1'b0;
      wait_limit_r <= '0;
      wait_over_r <= 1'b0;
    end else begin
      restart_symbol_r <= i_restart_symbol;
      restart_valid_r <= i_restart_valid;
      restart_move_r <= restart_valid_r && i_restart_valid
          && (i_restart_symbol != restart_symbol_r);
      landed_r <= restart_valid_r && sym_reached(i_p2_tag.symbol, restart_symbol_r);
      wait_limit_r <= done_period + FILL_W'(STEP_WAIT_LIMIT - 1);
      wait_over_r <= (epoch_count_r >= wait_limit_r);
    end
  end

  assign o_state = state_r;
  assign o_lock_event = lock_event && rst_n;
  assign o_loss_event = loss_event && rst_n;

  // Epoch, in the global scope so that a channel reset cannot bring an old value back
  logic [EPOCH_W-1:0] epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= EPOCH_W'(1);
    end else if (reset_start || (leave && rst_n)) begin
      epoch_r <= epoch_r + 1'b1;
    end
  end

  assign o_epoch = epoch_r;

  // Sweep request, held until the running pass ends
  logic sweep_wait_r;
  logic sweep;

  assign sweep = sweep_wait_r && !i_pass_busy && !i_sweep_busy;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sweep_wait_r <= 1'b0;
    end else if (leave) begin
      sweep_wait_r <= 1'b1;
    end else if (sweep) begin
      sweep_wait_r <= 1'b0;
    end
  end

  assign o_sweep = sweep;

  // Only the epoch, symbol, bank and period are read from the tag and banks
  logic unused_ok;
  assign unused_ok = &{1'b0, i_p2_tag, i_bank_cfg};

`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      state_r inside {CH_SEARCH, CH_COARSE, CH_PILOT_LOCK, CH_FILL, CH_TRACK});

  a_reset_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reset_cause |=> !rst_n_r);

  a_sweep_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_sweep |-> !i_pass_busy && !i_sweep_busy);

  a_lock_from_pilot :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_lock_event |-> state_r == CH_PILOT_LOCK);

  a_lock_or_loss :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(o_lock_event && o_loss_event));

  a_loss_leaves :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_loss_event |=> state_r == CH_SEARCH);

  a_settled_in_fill :
  assert property (@(posedge i_clk) disable iff (!rst_n) settled_count_r <= fill_count_r);

  a_track_after_period :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (state_r == CH_FILL) && (state_nxt == CH_TRACK) |-> fill_count_nxt >= done_period);

  a_epoch_on_leave :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      leave |=> o_epoch == $past(o_epoch) + 1'b1);
`endif

endmodule
