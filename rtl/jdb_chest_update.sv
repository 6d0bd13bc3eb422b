// Store update at the estimator's lead position, one beat per cycle. A pilot's
// least-squares estimate (bin times reference sign times 1/A) starts a fresh entry or moves
// the time average by 2^-a. The residual against the old average, scaled to the variance
// of one pilot estimate, feeds the noise average and the symbol MER. Entries past the age
// limit come out invalid, so every pass ages the store. A skipped pass measures its pilots
// for the MER but updates no entry, as if none of its bins were a pilot.
module jdb_chest_update
  import jdb_pkg::*;
  import jdb_chest_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input p2_beat_t   i_beat,
    input sc_info_t   i_info,
    input beat_ctx_t  i_ctx,
    input est_entry_t i_entry,
    input logic       i_restart,
    input sym_num_t   i_restart_symbol,
    input logic       i_restart_low,
    input sym_num_t   i_restart_low_symbol,

    // Validity at the lead, early for the smoothing weights
    output logic      o_meta_valid,
    output meta_t     o_meta,
    output beat_ctx_t o_meta_ctx,

    // Updated entry at the lead
    output logic       o_lead_valid,
    output lead_t      o_lead,
    output beat_ctx_t  o_lead_ctx,
    output est_entry_t o_entry,

    // Symbol MER terms, one per pilot with a residual
    output logic                   o_mer_valid,
    output logic [EST_POWER_W-1:0] o_mer_power,
    output logic [NOISE_FIX_W-1:0] o_mer_noise
);

  localparam int STAGES = UPDATE_STAGES;
  localparam int META_STAGE = UPDATE_META_STAGE;
  localparam int SHARE_FRAC = 16;
  localparam int SHARE_W = SHARE_FRAC + 1;
  localparam int DIFF_W = EST_W + 1;
  localparam int STEP_PROD_W = DIFF_W + SHARE_W + 1;
  localparam int MER_PROD_W = NOISE_FIX_W + SHARE_W;
  localparam logic [MEAN_COUNT_W-1:0] MEAN_COUNT_MAX = '1;
  localparam int MEAN_W = MEAN_COUNT_W + 1;
  // 2^a for every programmable a
  localparam int AVG_SPAN_W = 1 << SHIFT_SET_W;
  localparam int PROD_W = EST_W + GAIN_W + 1;
  localparam int SQ_W = 2 * DIFF_W;
  localparam int RES_W = NOISE_FIX_W + 1;
  localparam int POS_W = $clog2(NOISE_FIX_W);
  localparam logic [NOISE_FIX_W-1:0] NOISE_MAX = '1;
  localparam logic signed [EST_W-1:0] H_MAX = {1'b0, {(EST_W - 1) {1'b1}}};
  localparam logic signed [EST_W-1:0] H_MIN = {1'b1, {(EST_W - 1) {1'b0}}};

  // Beat carried through the stages
  logic [STAGES:1] valid_r;
  p2_beat_t [STAGES:1] beat_r;
  sc_info_t [STAGES:1] info_r;
  beat_ctx_t pass_ctx;
  est_entry_t [STAGES:1] old_r;
  logic [STAGES:1] update_r;
  logic write_ok;
  sym_num_t restart_age_r;
  logic restart_r;
  sym_num_t restart_low_age_r;
  logic restart_low_r;
  logic [STAGES:1] fresh_r;
  logic [STAGES:1] known_r;
  logic [STAGES:2] running_r;
  logic [SHARE_W-1:0] share_r;
  logic [MEAN_W-1:0] mean_next;
  logic [4:3][MEAN_W-1:0] mean_r;
  iq18_t [STAGES:5] h_new_r;
  iq18_t [4:3] hls_pipe_r;

  // Stage results
  logic sign;
  logic signed [EST_W-1:0] y_re_sel;
  logic signed [EST_W-1:0] y_im_sel;
  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W-1:0] prod_im_r;
  logic sign_r;
  logic [SYM_W-1:0] age_r;
  iq18_t hls_r;
  logic signed [DIFF_W-1:0] diff_re_r;
  logic signed [DIFF_W-1:0] diff_im_r;
  logic signed [STEP_PROD_W-1:0] step_re_r;
  logic signed [STEP_PROD_W-1:0] step_im_r;
  logic signed [SQ_W-1:0] sq_re_r;
  logic signed [SQ_W-1:0] sq_im_r;
  logic [NOISE_FIX_W-1:0] x_r;
  logic [NOISE_FIX_W-1:0] r_old_r;
  logic [SHARE_W-1:0] mean_share_r;
  logic signed [EST_POWER_W-1:0] hp_re_r;
  logic signed [EST_POWER_W-1:0] hp_im_r;
  logic [MER_PROD_W-1:0] kept_prod_r;
  logic [NOISE_FIX_W-1:0] sigma_steady_r;
  logic [NOISE_FIX_W-1:0] x_6_r;
  logic [NOISE_FIX_W-1:0] r_old_6_r;
  logic signed [RES_W-1:0] r_base_6_r;
  logic [NOISE_FIX_W-1:0] kept_running;
  logic [NOISE_FIX_W-1:0] sigma_7_r;
  logic signed [RES_W-1:0] t_r;
  logic [NOISE_FIX_W-1:0] r_old_7_r;
  logic [STAGES:7][EST_POWER_W-1:0] power_r;
  logic [NOISE_FIX_W-1:0] sigma_8_r;
  logic [NOISE_FIX_W-1:0] r_new_r;
  logic [NOISE_FIX_W-1:0] sigma_r;
  logic [POS_W-1:0] lead_pos;
  logic [NOISE_EXP_W-1:0] noise_exp;
  noise_t noise_new_r;

  // The symbol context only changes at a pass start, when no beat is in the pipeline, so
  // the stages read it directly rather than carrying it. Only update_ok may change between
  // beats, and stage 1 alone reads it.
  assign pass_ctx = i_ctx;
  assign write_ok = !pass_ctx.skip;

  // Beat pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r[1] <= i_beat;
    info_r[1] <= i_info;
    old_r[1] <= i_entry;
    update_r[1] <= i_ctx.update_ok && i_beat.valid && !i_beat.pad
                   && (i_info.is_cp || i_info.is_sp) && !i_info.excluded;
    for (int s = 2; s <= STAGES; s++) begin
      beat_r[s]   <= beat_r[s-1];
      info_r[s]   <= info_r[s-1];
      old_r[s]    <= old_r[s-1];
      update_r[s] <= update_r[s-1];
    end
    for (int s = 3; s <= STAGES; s++) begin
      fresh_r[s]   <= fresh_r[s-1];
      known_r[s]   <= known_r[s-1];
      running_r[s] <= running_r[s-1];
    end
    mean_r[4] <= mean_r[3];
    for (int s = 6; s <= STAGES; s++) begin
      h_new_r[s] <= h_new_r[s-1];
    end
  end

  // Stage 1: pilot product and entry age. A negative reference is taken as ~y * g + g
  // so that no negate sits in front of the multiplier.
  assign sign = i_info.is_cp ? i_info.cp_ref : i_info.sp_ref;
  assign y_re_sel = sign ? ~i_beat.bin.re : i_beat.bin.re;
  assign y_im_sel = sign ? ~i_beat.bin.im : i_beat.bin.im;

  always_ff @(posedge i_clk) begin
    prod_re_r <= y_re_sel * $signed({1'b0, i_ctx.gain});
    prod_im_r <= y_im_sel * $signed({1'b0, i_ctx.gain});
    sign_r <= sign;
    age_r <= i_ctx.symbol - i_entry.symbol;
    restart_age_r <= i_entry.symbol - i_restart_symbol;
    restart_r <= i_restart;
    restart_low_age_r <= i_entry.symbol - i_restart_low_symbol;
    restart_low_r <= i_restart_low;
  end

  // Stage 2: round the estimate, judge the age. A restart with a low end only takes the
  // entries written from that symbol on.
  always_ff @(posedge i_clk) begin
    hls_r.re <= round_gain(prod_re_r, sign_r, pass_ctx.gain);
    hls_r.im <= round_gain(prod_im_r, sign_r, pass_ctx.gain);
    fresh_r[2] <= old_r[1].valid && !age_r[SYM_W-1] && (age_r <= pass_ctx.age_limit)
        && !(update_r[1] && write_ok && restart_r && restart_age_r[SYM_W-1]
             && !(restart_low_r && restart_low_age_r[SYM_W-1]));
    known_r[2] <= (old_r[1].noise != '0);
    running_r[2] <= running_mean(old_r[1].count, pass_ctx.avg_shift);
  end

  assign mean_next = mean_rank(old_r[2].count);

  // Stage 3: residual against the old average, and the share of it that the average
  // takes. An entry starts as a running mean, 1/m for its m-th pilot, until 1/m would
  // fall below 2^-a, because a 2^-a average started from one pilot keeps most of that
  // pilot's noise for dozens of updates.
  always_ff @(posedge i_clk) begin
    diff_re_r <= DIFF_W'(hls_r.re) - DIFF_W'(old_r[2].h.re);
    diff_im_r <= DIFF_W'(hls_r.im) - DIFF_W'(old_r[2].h.im);
    hls_pipe_r[3] <= hls_r;
    mean_r[3] <= mean_next;
    if (running_r[2]) begin
      share_r <= mean_share(mean_next);
    end else begin
      share_r <= SHARE_W'(1) << (SHARE_FRAC - 32'(pass_ctx.avg_shift));
    end
  end

  assign o_meta_valid = valid_r[META_STAGE];
  assign o_meta_ctx = pass_ctx;
  assign o_meta.first = beat_r[META_STAGE].first;
  assign o_meta.present = beat_r[META_STAGE].valid && !beat_r[META_STAGE].pad;
  assign o_meta.excluded = info_r[META_STAGE].excluded;
  assign o_meta.valid = (update_r[META_STAGE] && write_ok) || fresh_r[META_STAGE];

  // Stage 4: step of the average and squared residual
  always_ff @(posedge i_clk) begin
    hls_pipe_r[4] <= hls_pipe_r[3];
    step_re_r <= diff_re_r * $signed({1'b0, share_r});
    step_im_r <= diff_im_r * $signed({1'b0, share_r});
    sq_re_r <= diff_re_r * diff_re_r;
    sq_im_r <= diff_im_r * diff_im_r;
  end

  // Stage 5: new average, residual energy, old noise average widened
  always_ff @(posedge i_clk) begin
    if (!update_r[4]) begin
      h_new_r[5] <= old_r[4].h;
    end else if (!fresh_r[4]) begin
      h_new_r[5] <= hls_pipe_r[4];
    end else begin
      h_new_r[5].re <= add_step(old_r[4].h.re, step_re_r);
      h_new_r[5].im <= add_step(old_r[4].h.im, step_im_r);
    end
    x_r <= nonzero(clamp_energy(SQ_W'(sq_re_r) + SQ_W'(sq_im_r)));
    r_old_r <= noise_value(old_r[4].noise);
    mean_share_r <= mean_share(mean_r[4]);
  end

  // Stage 6: the variance of one pilot estimate, from this residual. Against a running mean
  // of m - 1 pilots the residual holds 1 + 1/(m - 1) times that variance, so we keep
  // 1 - 1/m of it, and 1 - 2^-(a+1) once the average is exponential. Both the noise
  // average and the MER take this corrected value, because an average of raw residuals
  // reads high for as long as it remembers the first pilots of a running mean.
  always_ff @(posedge i_clk) begin
    kept_prod_r <= MER_PROD_W'(x_r) * MER_PROD_W'(mean_share_r);
    // a + 1 is formed one bit wider than a, or a = 15 would keep none of the residual
    sigma_steady_r <= x_r - (x_r >> ((SHIFT_SET_W + 1)'(pass_ctx.avg_shift) + 1'b1));
    x_6_r <= x_r;
    r_old_6_r <= r_old_r;
    r_base_6_r <= RES_W'(r_old_r) - RES_W'(half_step(pass_ctx.noise_shift));
    hp_re_r <= h_new_r[5].re * h_new_r[5].re;
    hp_im_r <= h_new_r[5].im * h_new_r[5].im;
  end

  // Stage 7: corrected variance, and its step against the old noise average as one
  // three-input add. The base carries half a step, so that the shift below rounds.
  assign kept_running = NOISE_FIX_W'(kept_prod_r >> SHARE_FRAC);

  always_ff @(posedge i_clk) begin
    sigma_7_r <= running_r[6] ? x_6_r - kept_running : sigma_steady_r;
    if (running_r[6]) begin
      t_r <= RES_W'(x_6_r) - r_base_6_r - RES_W'(kept_running);
    end else begin
      t_r <= RES_W'(sigma_steady_r) - r_base_6_r;
    end
    r_old_7_r  <= r_old_6_r;
    power_r[7] <= EST_POWER_W'(hp_re_r) + EST_POWER_W'(hp_im_r);
    for (int s = 8; s <= STAGES; s++) begin
      power_r[s] <= power_r[s-1];
    end
  end

  // Stage 8: new noise average. A floored step would leave the average about
  // (2^b - 1) / 2 low, so the step is rounded. A corrected variance is at least 1, and so
  // is the average.
  always_ff @(posedge i_clk) begin
    if (fresh_r[7] && known_r[7]) begin
      r_new_r <= NOISE_FIX_W'($signed(RES_W'(r_old_7_r)) + (t_r >>> pass_ctx.noise_shift));
    end else begin
      r_new_r <= sigma_7_r;
    end
    sigma_8_r <= sigma_7_r;
  end

  // Stage 9: pack the noise word, beside the entry
  always_comb begin
    lead_pos = '0;
    for (int b = 0; b < NOISE_FIX_W; b++) begin
      if (r_new_r[b]) begin
        lead_pos = POS_W'(b);
      end
    end
    noise_exp = (lead_pos >= POS_W'(NOISE_MANT_W)) ?
        NOISE_EXP_W'(lead_pos - POS_W'(NOISE_MANT_W - 1)) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (update_r[8] && write_ok && fresh_r[8]) begin
      noise_new_r.exp  <= noise_exp;
      noise_new_r.mant <= NOISE_MANT_W'(r_new_r >> noise_exp);
    end else if (fresh_r[8]) begin
      noise_new_r <= old_r[8].noise;
    end else begin
      noise_new_r <= '0;
    end
    sigma_r <= sigma_8_r;
  end

  // Updated entry. The new average also goes to the MER in a skipped pass, so the old one
  // is picked here.
  always_comb begin
    o_entry.h = write_ok ? h_new_r[STAGES] : old_r[STAGES].h;
    o_entry.valid = (update_r[STAGES] && write_ok) || fresh_r[STAGES];
    o_entry.symbol = (update_r[STAGES] && write_ok) ? pass_ctx.symbol : old_r[STAGES].symbol;
    o_entry.noise = noise_new_r;
    if (!fresh_r[STAGES]) begin
      o_entry.count = '0;
    end else if (update_r[STAGES] && write_ok && running_r[STAGES]) begin
      o_entry.count = old_r[STAGES].count + 1'b1;
    end else begin
      o_entry.count = old_r[STAGES].count;
    end
  end

  assign o_lead_valid = valid_r[STAGES];
  assign o_lead_ctx = pass_ctx;
  assign o_lead.meta.first = beat_r[STAGES].first;
  assign o_lead.meta.present = beat_r[STAGES].valid && !beat_r[STAGES].pad;
  assign o_lead.meta.excluded = info_r[STAGES].excluded;
  assign o_lead.meta.valid = o_entry.valid;
  assign o_lead.beat = beat_r[STAGES];
  assign o_lead.info = info_r[STAGES];
  assign o_lead.h = o_entry.h;
  assign o_lead.noise = o_entry.noise;

  assign o_mer_valid = valid_r[STAGES] && update_r[STAGES] && fresh_r[STAGES];
  assign o_mer_power = power_r[STAGES];
  assign o_mer_noise = sigma_r;

  // Round (p + sign * g) / 2^15 and saturate to 18 bits
  function automatic logic signed [EST_W-1:0] round_gain(
      input logic signed [PROD_W-1:0] prod, input logic neg, input logic [GAIN_W-1:0] gain);
    // The fraction bits drop out in the shift
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PROD_W:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [PROD_W-GAIN_FRAC:0] head;
    sum = (PROD_W + 1)'(prod) + (neg ? (PROD_W + 1)'(gain) : '0)
        + (PROD_W + 1)'(1 << (GAIN_FRAC - 1));
    head = sum[PROD_W:GAIN_FRAC];
    if (head > (PROD_W - GAIN_FRAC + 1)'(H_MAX)) begin
      return H_MAX;
    end else if (head < (PROD_W - GAIN_FRAC + 1)'(H_MIN)) begin
      return H_MIN;
    end
    return head[EST_W-1:0];
  endfunction

  // Half of the noise-average step 2^-b, zero for b = 0
  function automatic logic [NOISE_FIX_W-1:0] half_step(input logic [SHIFT_SET_W-1:0] shift);
    return (shift == '0) ? '0 : NOISE_FIX_W'(1) << (shift - SHIFT_SET_W'(1));
  endfunction

  // Rank m of an entry's next pilot in its running mean, from a count of m - 2
  function automatic logic [MEAN_W-1:0] mean_rank(input logic [MEAN_COUNT_W-1:0] count);
    return MEAN_W'(count) + MEAN_W'(2);
  endfunction

  // The m-th pilot of an entry still joins a running mean when 1/m is at least 2^-a
  function automatic logic running_mean(input logic [MEAN_COUNT_W-1:0] count,
                                        input logic [SHIFT_SET_W-1:0] shift);
    return (count != MEAN_COUNT_MAX)
        && ((AVG_SPAN_W'(1) << shift) >= AVG_SPAN_W'(mean_rank(count)));
  endfunction

  // 1/m in Q1.16, rounded, for m = 2..8
  function automatic logic [SHARE_W-1:0] mean_share(input logic [MEAN_W-1:0] mean);
    case (mean)
      MEAN_W'(2): return SHARE_W'(32768);
      MEAN_W'(3): return SHARE_W'(21845);
      MEAN_W'(4): return SHARE_W'(16384);
      MEAN_W'(5): return SHARE_W'(13107);
      MEAN_W'(6): return SHARE_W'(10923);
      MEAN_W'(7): return SHARE_W'(9362);
      default: return SHARE_W'(8192);
    endcase
  endfunction

  // h + floor((d * share + 2^15) / 2^16), as one three-input add
  function automatic logic signed [EST_W-1:0] add_step(input logic signed [EST_W-1:0] h,
                                                       input logic signed [STEP_PROD_W-1:0] prod);
    logic signed [STEP_PROD_W-1:0] sum;
    sum = (STEP_PROD_W'(h) <<< SHARE_FRAC) + prod + STEP_PROD_W'(1 << (SHARE_FRAC - 1));
    return EST_W'(sum >>> SHARE_FRAC);
  endfunction

  function automatic logic [NOISE_FIX_W-1:0] clamp_energy(input logic signed [SQ_W-1:0] energy);
    return (energy > SQ_W'(NOISE_MAX)) ? NOISE_MAX : energy[NOISE_FIX_W-1:0];
  endfunction

  function automatic logic [NOISE_FIX_W-1:0] nonzero(input logic [NOISE_FIX_W-1:0] value);
    return (value == '0) ? NOISE_FIX_W'(1) : value;
  endfunction

`ifndef SYNTHESIS
  beat_ctx_t held_ctx;

  always_comb begin
    held_ctx = i_ctx;
    held_ctx.update_ok = 1'b0;
  end

  a_ctx_steady_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r != '0) |-> $stable(held_ctx));
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES] && update_r[STAGES] && fresh_r[STAGES] && running_r[STAGES]
    |-> old_r[STAGES].count != MEAN_COUNT_MAX);
  // Only a pass that writes the store makes a new noise average. A skipped pass writes an
  // entry back with the noise word it held, which is 0 while it has one pilot.
  a_noise_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[8] && update_r[8] && write_ok && fresh_r[8] |=> noise_new_r.mant != '0);
`endif

endmodule
