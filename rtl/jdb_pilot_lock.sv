// Pilot lock of one channel, on the pass-2 stream at the bank output. Before lock we
// correlate continuous-pilot energy against integer carrier offset trials, ask the loop
// for at most one correction per NCO generation, and declare lock once the offset reads
// zero for the programmed number of symbols. In fill we find the scattered-pilot phase,
// and from fill on we watch the pilot energy and the fit for loss of lock. Each decision
// compares energies of one symbol, so we scale the energy by the level of the symbol before.
module jdb_pilot_lock
  import jdb_pkg::*;
#(
    localparam int OFFSET_W = $clog2(INT_SEARCH + 1) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input live_cfg_t i_live,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic [GEN_W-1:0] i_nco_gen,
    input logic i_p2_start,
    input frame_tag_t i_p2_tag,
    input p2_beat_t i_p2_beat,
    input sc_info_t i_p2_info,
    input fit_t i_fit,
    output logic o_int_corr_valid,
    output logic signed [OFFSET_W-1:0] o_int_corr,
    output logic signed [OFFSET_W-1:0] o_int_offset,
    output logic o_lock,
    output logic o_loss,
    output logic o_sp_phase_valid,
    output logic [SP_POS_W-1:0] o_sp_phase
);

  localparam int E_W = 24;
  localparam int SQ_W = 36;

  // The largest energy of the last symbol is placed at bit LEVEL_TOP, which leaves 8 bits
  // of headroom for a level that rises before the shift follows it
  localparam int LEVEL_TOP = 15;
  localparam int SHIFT_MAX = SQ_W - E_W;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int SP_SHIFT_W = SP_POS_W - 1;
  localparam int CONFIRM_W = 4;
  localparam int CORR_COUNT_W = 8;

  // The banks number the pad beats on from N and keep IDX_W bits of the count, so the
  // last 8K pad reads EST_HALF_MAX - 1
  localparam int INDEX_SPAN = 2 ** IDX_W;
  localparam sc_index_t LAST_PAD_4K = sc_index_t'((N_MIN + EST_HALF_MAX - 1) % INDEX_SPAN);
  localparam sc_index_t LAST_PAD_8K = sc_index_t'((N_MAX + EST_HALF_MAX - 1) % INDEX_SPAN);

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Energy pipeline
  logic sq_valid_r;
  logic sq_first_r;
  logic sq_last_r;
  logic sq_end_r;
  logic sq_cp_r;
  logic sq_excluded_r;
  logic sq_include_r;
  logic sq_counted_r;
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic pw_valid_r;
  logic pw_first_r;
  logic pw_last_r;
  logic pw_end_r;
  logic pw_cp_r;
  logic pw_excluded_r;
  logic pw_include_r;
  logic pw_counted_r;
  logic [SQ_W-1:0] power_r;
  logic [SQ_W-1:0] power_shifted;
  logic e_valid_r;
  logic e_first_r;
  logic e_last_r;
  logic e_end_r;
  logic e_cp_r;
  logic e_excluded_r;
  logic e_include_r;
  logic [E_W-1:0] energy_r;
  sc_index_t end_index;
  logic beat_end;
  logic beat_real;

  // Energy scale
  logic [SQ_W-1:0] level_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [SHIFT_W-1:0] level_shift;
  logic [SHIFT_W-1:0] decay_shift;

  // Trials
  logic trial_done;
  offset_t trial_offset;
  logic trial_strong;
  logic trial_zero_strong;
  logic [GEN_W-1:0] sym_gen_r;

  // Integer offset decisions
  logic in_acq;
  logic in_watch;
  logic gen_current;
  logic corr_blocked;
  logic corr_limit;
  logic [CONFIRM_W-1:0] confirm_r;
  logic [CONFIRM_W-1:0] confirm_inc;
  logic [CONFIRM_W-1:0] confirm_need;
  logic corr_made_r;
  logic [GEN_W-1:0] corr_gen_r;
  offset_t last_corr_r;
  offset_t corr_effective;
  logic [CORR_COUNT_W-1:0] corr_count_r;
  offset_t int_offset_r;
  logic corr_valid_r;
  offset_t corr_r;
  logic lock_r;

  // Lock watch
  logic fit_bad_r;
  logic fit_seen_ok_r;
  logic symbol_bad;
  logic [CONFIRM_W-1:0] bad_count_r;
  logic [CONFIRM_W-1:0] bad_need;
  logic loss_r;

  // Scattered-pilot phase
  logic [SP_POS_W-1:0] sp_spacing;
  logic [SP_SHIFT_W-1:0] sp_shift;
  logic [SP_POS_W-1:0] sp_offset;
  logic [SP_POS_W-1:0] sp_period;

  // Bin energy
  assign end_index = (i_p2_tag.mode == FFT_8K) ? LAST_PAD_8K : LAST_PAD_4K;
  assign beat_real = i_p2_beat.valid && !i_p2_beat.pad;
  assign beat_end  = i_p2_beat.valid && i_p2_beat.pad && (i_p2_beat.index == end_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
      pw_valid_r <= 1'b0;
      e_valid_r  <= 1'b0;
    end else begin
      sq_valid_r <= i_p2_beat.valid;
      pw_valid_r <= sq_valid_r;
      e_valid_r  <= pw_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_first_r <= i_p2_beat.first;
    sq_last_r <= beat_real && i_p2_beat.last;
    sq_end_r <= beat_end;
    sq_cp_r <= beat_real && i_p2_info.is_cp;
    sq_excluded_r <= beat_real && i_p2_info.excluded;
    sq_include_r <= beat_real && !i_p2_info.is_cp && !i_p2_info.excluded && !i_p2_info.is_plc;
    sq_counted_r <= beat_real && !i_p2_info.excluded;
    sq_re_r <= SQ_W'(i_p2_beat.bin.re * i_p2_beat.bin.re);
    sq_im_r <= SQ_W'(i_p2_beat.bin.im * i_p2_beat.bin.im);
    pw_first_r <= sq_first_r;
    pw_last_r <= sq_last_r;
    pw_end_r <= sq_end_r;
    pw_cp_r <= sq_cp_r;
    pw_excluded_r <= sq_excluded_r;
    pw_include_r <= sq_include_r;
    pw_counted_r <= sq_counted_r;
    power_r <= sq_re_r + sq_im_r;
    e_first_r <= pw_first_r;
    e_last_r <= pw_last_r;
    e_end_r <= pw_end_r;
    e_cp_r <= pw_cp_r;
    e_excluded_r <= pw_excluded_r;
    e_include_r <= pw_include_r;
    energy_r <= (power_shifted >= SQ_W'(2 ** E_W)) ? '1 : E_W'(power_shifted);
  end

  assign power_shifted = power_r >> shift_r;

  // Energy scale of the next symbol
  // The level is the OR of the powers of the symbol's real, non-excluded bins, whose leading
  // one is that of the largest. Excluded bins never reach a trial or a class sum, so a strong
  // tone in an exclusion band is kept out of the scale.
  always_comb begin
    level_shift = '0;
    for (int b = 1; b <= SHIFT_MAX; b++) begin
      if (level_r[LEVEL_TOP+b]) begin
        level_shift = SHIFT_W'(b);
      end
    end
    for (int b = LEVEL_TOP + SHIFT_MAX + 1; b < SQ_W; b++) begin
      if (level_r[b]) begin
        level_shift = SHIFT_W'(SHIFT_MAX);
      end
    end
  end

  // Once locked the shift falls by at most one a symbol, so the bins of a signal that
  // returns after up to 8 silent symbols still fit. Before lock it follows the level at once.
  assign decay_shift = (!in_watch || (shift_r == '0)) ? '0 : shift_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      shift_r <= SHIFT_W'(SHIFT_MAX);
    end else if (pw_valid_r && pw_end_r) begin
      level_r <= '0;
      shift_r <= (level_shift > decay_shift) ? level_shift : decay_shift;
    end else if (pw_valid_r && pw_counted_r) begin
      level_r <= level_r | power_r;
    end
  end

  // Integer offset trials
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_gen_r <= '0;
    end else if (i_p2_start) begin
      sym_gen_r <= i_p2_tag.nco_gen;
    end
  end

  jdb_lock_trial #(
      .E_W(E_W)
  ) u_trial (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_p2_start),
      .i_valid      (e_valid_r),
      .i_end        (e_end_r),
      .i_energy     (energy_r),
      .i_cp         (e_cp_r),
      .i_excluded   (e_excluded_r),
      .i_threshold  (i_live.lock_threshold),
      .o_done       (trial_done),
      .o_offset     (trial_offset),
      .o_strong     (trial_strong),
      .o_zero_strong(trial_zero_strong)
  );

  // Decisions before lock
  assign in_acq = (i_state == CH_COARSE) || (i_state == CH_PILOT_LOCK);
  assign in_watch = (i_state == CH_FILL) || (i_state == CH_TRACK);
  assign gen_current = (sym_gen_r == i_nco_gen);
  assign corr_blocked = corr_made_r && (corr_gen_r == i_nco_gen);
  assign corr_limit = (i_live.max_corrections != '0) && (corr_count_r >= i_live.max_corrections);
  assign confirm_inc = (confirm_r == '1) ? confirm_r : confirm_r + 1'b1;
  assign confirm_need = (i_live.lock_confirm == '0) ? CONFIRM_W'(1) : i_live.lock_confirm;

  // A symbol from before the last correction still shows that correction
  assign corr_effective = trial_offset - last_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirm_r <= '0;
      corr_made_r <= 1'b0;
      corr_gen_r <= '0;
      last_corr_r <= '0;
      corr_count_r <= '0;
      int_offset_r <= '0;
      corr_valid_r <= 1'b0;
      corr_r <= '0;
      lock_r <= 1'b0;
    end else if (i_state == CH_SEARCH) begin
      confirm_r <= '0;
      corr_made_r <= 1'b0;
      last_corr_r <= '0;
      corr_count_r <= '0;
      int_offset_r <= '0;
      corr_valid_r <= 1'b0;
      lock_r <= 1'b0;
    end else begin
      corr_valid_r <= 1'b0;
      lock_r <= 1'b0;
      if (trial_done && in_acq && gen_current) begin
        if (trial_strong && (trial_offset != '0)) begin
          confirm_r <= '0;
          if (!corr_blocked && !corr_limit) begin
            corr_valid_r <= 1'b1;
            corr_r <= trial_offset;
            corr_made_r <= 1'b1;
            corr_gen_r <= i_nco_gen;
            last_corr_r <= trial_offset;
            corr_count_r <= corr_count_r + 1'b1;
            int_offset_r <= sat_offset(int_offset_r, trial_offset);
          end
        end else if (trial_strong) begin
          confirm_r <= confirm_inc;
          lock_r <= (i_state == CH_PILOT_LOCK) && (confirm_inc >= confirm_need);
        end else begin
          confirm_r <= '0;
        end
      end else if (trial_done && in_acq && corr_made_r) begin
        if (!trial_strong || (corr_effective != '0)) begin
          confirm_r <= '0;
        end
      end
    end
  end

  function automatic offset_t sat_offset(input offset_t total, input offset_t step);
    logic signed [OFFSET_W:0] sum;
    sum = {total[OFFSET_W-1], total} + {step[OFFSET_W-1], step};
    if (sum[OFFSET_W] != sum[OFFSET_W-1]) begin
      return sum[OFFSET_W] ? {1'b1, {(OFFSET_W - 1) {1'b0}}} : {1'b0, {(OFFSET_W - 1) {1'b1}}};
    end
    return sum[OFFSET_W-1:0];
  endfunction

  // Lock watch: pilot energy from fill on, the fit once it has been good or in track
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_bad_r <= 1'b0;
      fit_seen_ok_r <= 1'b0;
    end else if (!in_watch) begin
      fit_bad_r <= 1'b0;
      fit_seen_ok_r <= 1'b0;
    end else if (i_fit.valid) begin
      fit_bad_r <= !i_fit.ok || (i_fit.quality < i_live.fit_threshold);
      if (i_fit.ok) begin
        fit_seen_ok_r <= 1'b1;
      end
    end
  end

  assign symbol_bad = (trial_offset != '0) || !trial_zero_strong
      || (fit_bad_r && (fit_seen_ok_r || (i_state == CH_TRACK)));
  assign bad_need = (i_live.loss_count == '0) ? CONFIRM_W'(1) : i_live.loss_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_count_r <= '0;
      loss_r <= 1'b0;
    end else begin
      loss_r <= 1'b0;
      if (!in_watch && !in_acq) begin
        bad_count_r <= '0;
      end else if (trial_done && in_acq && gen_current && trial_strong && (trial_offset != '0)
                   && !corr_blocked && corr_limit) begin
        loss_r <= 1'b1;
      end else if (trial_done && in_watch) begin
        if (!symbol_bad) begin
          bad_count_r <= '0;
        end else if (bad_count_r + 1'b1 >= bad_need) begin
          bad_count_r <= '0;
          loss_r <= 1'b1;
        end else begin
          bad_count_r <= bad_count_r + 1'b1;
        end
      end
    end
  end

  // Scattered-pilot phase in fill
  assign sp_spacing = i_bank_cfg[i_p2_tag.cfg_bank].sp_spacing;
  assign sp_shift   = i_bank_cfg[i_p2_tag.cfg_bank].sp_shift;
  assign sp_offset  = i_bank_cfg[i_p2_tag.cfg_bank].sp_offset;
  assign sp_period  = i_bank_cfg[i_p2_tag.cfg_bank].sp_period;

  jdb_lock_sp #(
      .E_W(E_W)
  ) u_sp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_state == CH_FILL),
      .i_start  (i_p2_start),
      .i_symbol (i_p2_tag.symbol),
      .i_spacing(sp_spacing),
      .i_shift  (sp_shift),
      .i_offset (sp_offset),
      .i_period (sp_period),
      .i_valid  (e_valid_r),
      .i_first  (e_first_r),
      .i_last   (e_last_r),
      .i_include(e_include_r),
      .i_energy (energy_r),
      .o_valid  (o_sp_phase_valid),
      .o_phase  (o_sp_phase)
  );

  assign o_int_corr_valid = corr_valid_r;
  assign o_int_corr = corr_r;
  assign o_int_offset = int_offset_r;
  assign o_lock = lock_r;
  assign o_loss = loss_r;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_live, i_bank_cfg, i_p2_tag, i_p2_info, i_fit};

`ifndef SYNTHESIS
  a_one_corr_per_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_int_corr_valid |-> !$past(
      corr_made_r && corr_gen_r == i_nco_gen
  ));

  a_corr_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_int_corr_valid |-> o_int_corr != '0);

  a_lock_in_pilot_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |-> i_state == CH_PILOT_LOCK);

  a_lock_without_corr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |-> !o_int_corr_valid);

  a_stream_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_start |-> !i_p2_beat.valid);

  // Pads numbered as the banks number them, and the end on the last of them
  logic [$clog2(EST_HALF_MAX + 1)-1:0] pads_seen_r;
  sc_index_t pad_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_p2_start) begin
      pads_seen_r <= '0;
    end else if (i_p2_beat.valid && i_p2_beat.pad) begin
      pads_seen_r <= pads_seen_r + 1'b1;
    end
  end

  assign pad_expected = IDX_W'(((i_p2_tag.mode == FFT_8K) ? N_MAX : N_MIN) + int'(pads_seen_r));

  a_pad_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_beat.valid && i_p2_beat.pad |-> i_p2_beat.index == pad_expected);

  a_end_on_last_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_beat.valid && i_p2_beat.pad |-> beat_end == (int'(pads_seen_r) == EST_HALF_MAX - 1));
`endif

endmodule
