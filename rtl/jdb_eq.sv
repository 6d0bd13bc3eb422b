// One-tap equalizer. Each bin is multiplied by the conjugate of its estimate and by
// the reciprocal of |H|^2, and the reliability is |H|^2 g^2 / noise in quarter decibels
// from base-2 logarithms (g = 1/A converts the pilot-domain noise to the data domain).
// A bin with no noise average of its own (a PLC bin, or one that no pilot visits) takes a
// running mean of the averages of the bins before it, kept from symbol to symbol.
// Active bins are held back by one so that the last one of the symbol carries last.
module jdb_eq
  import jdb_pkg::*;
  import jdb_chest_pkg::*;
  import jdb_eq_log2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input frame_tag_t i_p2_tag,
    input logic i_p2_emit,
    input bank_cfg_t [1:0] i_bank_cfg,
    input p2_beat_t i_beat,
    input sc_info_t i_info,
    input iq18_t i_est,
    input logic i_est_valid,
    input noise_t i_noise,
    output logic o_valid,
    output eq_beat_t o_beat
);

  localparam int STAGES = 13;
  localparam int CONJ_W = 2 * EST_W;
  localparam int POWER_W = EST_POWER_W;
  localparam int RECIP_EXP_W = $clog2(POWER_W + 1);
  localparam int RECIP_AT = 10;
  localparam int CMULT_AT = 3;
  localparam int LOG_AT = 5;
  localparam int REL_AT = 8;
  localparam int ALIGN = RECIP_FRAC;
  localparam int SCALED_W = 22;
  localparam int OUT_SHIFT = 21;
  localparam int PROD_W = SCALED_W + RECIP_OUT_W + 1;
  localparam int REL_W = 16;
  localparam int REL_PROD_W = REL_W + $bits(QDB_PER_LOG2) + 1;
  localparam int QDB_SHIFT = QDB_PER_LOG2_FRAC + LOG2_OUT_FRAC;
  localparam int VALUE_W = $bits(iq16_t) / 2;
  localparam int RELIABILITY_W = 8;
  localparam int POWER_LOG_W = $clog2(POWER_W) + LOG2_OUT_FRAC;
  localparam int GAIN_LOG_W = $clog2(GAIN_W) + LOG2_OUT_FRAC;
  // Running noise mean with 2^-LEVEL_SHIFT per bin and LEVEL_FRAC fraction bits
  localparam int LEVEL_SHIFT = 5;
  localparam int LEVEL_FRAC = LEVEL_SHIFT + 4;
  localparam int LEVEL_W = NOISE_FIX_W + LEVEL_FRAC;
  localparam int NOISE_LOG_W = $clog2(LEVEL_W) + LOG2_OUT_FRAC;
  localparam int LOG_ONE = 1 << LOG2_OUT_FRAC;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};
  localparam logic signed [VALUE_W-1:0] VALUE_MAX = {1'b0, {(VALUE_W - 1) {1'b1}}};
  localparam logic [RELIABILITY_W-1:0] RELIABILITY_MAX = '1;

  typedef struct packed {
    logic active;
    logic last;
    logic est_ok;
    sym_num_t symbol;
    sc_type_e kind;
    sc_index_t index;
  } slot_t;

  typedef logic signed [CONJ_W-1:0] conj_t;
  typedef logic signed [REL_PROD_W-1:0] rel_prod_t;

  logic [STAGES:1] valid_r;
  slot_t [STAGES:1] slot_r;
  logic noise_own_r;
  logic [NOISE_FIX_W-1:0] noise_fix_r;
  logic [LEVEL_W-1:0] noise_own_level;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] noise_level_r;
  logic [GAIN_W-1:0] gain_r;
  logic signed [POWER_W-1:0] pow_re_r;
  logic signed [POWER_W-1:0] pow_im_r;
  logic [POWER_W-1:0] power_r;

  logic conj_valid;
  logic signed [CONJ_W-1:0] conj_re;
  logic signed [CONJ_W-1:0] conj_im;
  conj_t [RECIP_AT:CMULT_AT+1] conj_re_r;
  conj_t [RECIP_AT:CMULT_AT+1] conj_im_r;

  logic recip_valid;
  logic [RECIP_OUT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_shift;
  logic recip_zero;
  logic signed [SCALED_W-1:0] scaled_re_r;
  logic signed [SCALED_W-1:0] scaled_im_r;
  logic [RECIP_OUT_W-1:0] mant_r;
  logic zero_r;
  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W-1:0] prod_im_r;
  logic zero_2_r;
  iq16_t value_r;

  logic power_log_valid;
  logic [POWER_LOG_W-1:0] power_log;
  logic power_zero;
  logic gain_log_valid;
  logic [GAIN_LOG_W-1:0] gain_log;
  logic gain_zero;
  logic noise_log_valid;
  logic [NOISE_LOG_W-1:0] noise_log;
  logic noise_zero;
  logic [GAIN_LOG_W-1:0] gain_log_r;
  logic gain_zero_r;
  logic signed [REL_W-1:0] rel_log_r;
  logic rel_void_r;
  rel_prod_t rel_prod_r;
  logic rel_void_2_r;
  logic [STAGES:REL_AT][RELIABILITY_W-1:0] rel_r;

  eq_beat_t held_r;
  logic held_valid_r;
  logic flush_r;
  eq_beat_t arrive;

  // Valid and slot pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_beat.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r[1].active <= i_beat.valid && !i_beat.pad && !i_info.excluded && i_p2_emit;
    slot_r[1].last   <= i_beat.last;
    slot_r[1].est_ok <= i_est_valid;
    slot_r[1].symbol <= i_p2_tag.symbol;
    slot_r[1].index  <= i_beat.index;
    if (i_info.is_cp) begin
      slot_r[1].kind <= SC_CP;
    end else if (i_info.is_plc) begin
      slot_r[1].kind <= SC_PLC;
    end else if (i_info.is_sp) begin
      slot_r[1].kind <= SC_SP;
    end else begin
      slot_r[1].kind <= SC_DATA;
    end
    for (int s = 2; s <= STAGES; s++) begin
      slot_r[s] <= slot_r[s-1];
    end
  end

  // Y conj(H), kept at full width
  jdb_cmult #(
      .A_W  (EST_W),
      .B_W  (EST_W),
      .OUT_W(CONJ_W),
      .SHIFT(1)
  ) u_conj (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_beat.valid),
      .i_conj_b(1'b1),
      .i_a_re  (i_beat.bin.re),
      .i_a_im  (i_beat.bin.im),
      .i_b_re  (i_est.re),
      .i_b_im  (i_est.im),
      .o_valid (conj_valid),
      .o_re    (conj_re),
      .o_im    (conj_im)
  );

  always_ff @(posedge i_clk) begin
    conj_re_r[CMULT_AT+1] <= conj_re;
    conj_im_r[CMULT_AT+1] <= conj_im;
    for (int s = CMULT_AT + 2; s <= RECIP_AT; s++) begin
      conj_re_r[s] <= conj_re_r[s-1];
      conj_im_r[s] <= conj_im_r[s-1];
    end
  end

  // |H|^2 and its reciprocal
  always_ff @(posedge i_clk) begin
    pow_re_r <= i_est.re * i_est.re;
    pow_im_r <= i_est.im * i_est.im;
    gain_r   <= i_bank_cfg[i_p2_tag.cfg_bank].pilot_gain;
  end

  always_ff @(posedge i_clk) begin
    power_r <= POWER_W'(pow_re_r) + POWER_W'(pow_im_r);
  end

  // Noise of the bin, or the running mean. Excluded bins are never read, because their
  // entries can still hold noise from before the exclusion.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_own_r <= 1'b0;
    end else begin
      noise_own_r <= i_beat.valid && !i_info.excluded && (i_noise.mant != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    noise_fix_r <= noise_value(i_noise);
  end

  assign noise_own_level = {noise_fix_r, LEVEL_FRAC'(0)};

  // The first average after a reset loads the mean
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else if (noise_own_r) begin
      if (level_r == '0) begin
        level_r <= noise_own_level;
      end else begin
        level_r <= level_r - (level_r >> LEVEL_SHIFT)
                 + (LEVEL_W'(noise_fix_r) << (LEVEL_FRAC - LEVEL_SHIFT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    noise_level_r <= noise_own_r ? noise_own_level : level_r;
  end

  jdb_recip #(
      .IN_W (POWER_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[2]),
      .i_x    (power_r),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  // X = Y conj(H) / |H|^2 in Q3.12: (c << 1) mant 2^-17 2^-e 2^12, with c pre-shifted
  always_ff @(posedge i_clk) begin
    scaled_re_r <= align(conj_re_r[RECIP_AT], recip_shift);
    scaled_im_r <= align(conj_im_r[RECIP_AT], recip_shift);
    mant_r <= recip_mant;
    zero_r <= recip_zero;
  end

  always_ff @(posedge i_clk) begin
    prod_re_r <= scaled_re_r * $signed({1'b0, mant_r});
    prod_im_r <= scaled_im_r * $signed({1'b0, mant_r});
    zero_2_r  <= zero_r;
  end

  always_ff @(posedge i_clk) begin
    value_r.re <= zero_2_r ? '0 : round_value(prod_re_r);
    value_r.im <= zero_2_r ? '0 : round_value(prod_im_r);
  end

  // Reliability in the log domain
  jdb_eq_log2 #(
      .IN_W(POWER_W)
  ) u_power_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[2]),
      .i_x    (power_r),
      .o_valid(power_log_valid),
      .o_log  (power_log),
      .o_zero (power_zero)
  );

  jdb_eq_log2 #(
      .IN_W(GAIN_W)
  ) u_gain_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[1]),
      .i_x    (gain_r),
      .o_valid(gain_log_valid),
      .o_log  (gain_log),
      .o_zero (gain_zero)
  );

  jdb_eq_log2 #(
      .IN_W(LEVEL_W)
  ) u_noise_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[2]),
      .i_x    (noise_level_r),
      .o_valid(noise_log_valid),
      .o_log  (noise_log),
      .o_zero (noise_zero)
  );

  always_ff @(posedge i_clk) begin
    gain_log_r  <= gain_log;
    gain_zero_r <= gain_zero;
  end

  always_ff @(posedge i_clk) begin
    rel_log_r <= REL_W'(power_log) + REL_W'({gain_log_r, 1'b0})
               - REL_W'((2 * GAIN_FRAC - LEVEL_FRAC) * LOG_ONE) - REL_W'(noise_log);
    rel_void_r <= power_zero || gain_zero_r || noise_zero;
    rel_prod_r <= rel_log_r * $signed({1'b0, QDB_PER_LOG2});
    rel_void_2_r <= rel_void_r;
    rel_r[REL_AT] <= rel_void_2_r ? '0 : quarter_db(rel_prod_r);
    for (int s = REL_AT + 1; s <= STAGES; s++) begin
      rel_r[s] <= rel_r[s-1];
    end
  end

  // Beat at the end of the pipeline
  always_comb begin
    arrive.last = 1'b0;
    arrive.symbol = slot_r[STAGES].symbol;
    arrive.kind = slot_r[STAGES].kind;
    arrive.index = slot_r[STAGES].index;
    arrive.reliability = slot_r[STAGES].est_ok ? rel_r[STAGES] : '0;
    arrive.value = slot_r[STAGES].est_ok ? value_r : '0;
  end

  // Hold one active beat until the next one or the symbol's end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      flush_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= 1'b0;
      flush_r <= 1'b0;
      if (flush_r) begin
        o_valid <= 1'b1;
        held_valid_r <= 1'b0;
      end
      if (valid_r[STAGES] && slot_r[STAGES].active) begin
        o_valid <= held_valid_r || flush_r;
        held_valid_r <= 1'b1;
        flush_r <= slot_r[STAGES].last;
      end else if (valid_r[STAGES] && slot_r[STAGES].last && held_valid_r && !flush_r) begin
        o_valid <= 1'b1;
        held_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES] && slot_r[STAGES].active) begin
      held_r <= arrive;
      held_r.last <= slot_r[STAGES].last;
    end
    o_beat <= held_r;
    if (!flush_r) begin
      o_beat.last <= valid_r[STAGES] && slot_r[STAGES].last && !slot_r[STAGES].active;
    end
  end

  function automatic logic signed [SCALED_W-1:0] align(input logic signed [CONJ_W-1:0] value,
                                                       input logic [RECIP_EXP_W-1:0] shift);
    logic signed [CONJ_W+ALIGN-1:0] wide;
    if (shift >= RECIP_EXP_W'(ALIGN)) begin
      wide = (CONJ_W + ALIGN)'(value >>> (shift - RECIP_EXP_W'(ALIGN)));
    end else begin
      wide = (CONJ_W + ALIGN)'(value) <<< (RECIP_EXP_W'(ALIGN) - shift);
    end
    if (wide > (CONJ_W + ALIGN)'(SCALED_MAX)) begin
      return SCALED_MAX;
    end else if (wide < -(CONJ_W + ALIGN)'(SCALED_MAX)) begin
      return -SCALED_MAX;
    end
    return wide[SCALED_W-1:0];
  endfunction

  function automatic logic signed [VALUE_W-1:0] round_value(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-OUT_SHIFT:0] head;
    head = (PROD_W - OUT_SHIFT + 1)'((value + (PROD_W'(1) <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT);
    if (head > (PROD_W - OUT_SHIFT + 1)'(VALUE_MAX)) begin
      return VALUE_MAX;
    end else if (head < -(PROD_W - OUT_SHIFT + 1)'(VALUE_MAX)) begin
      return -VALUE_MAX;
    end
    return head[VALUE_W-1:0];
  endfunction

  function automatic logic [RELIABILITY_W-1:0] quarter_db(input rel_prod_t value);
    rel_prod_t rounded;
    rounded = (value + REL_PROD_W'(1 << (QDB_SHIFT - 1))) >>> QDB_SHIFT;
    if (rounded < 0) begin
      return '0;
    end else if (rounded > REL_PROD_W'(RELIABILITY_MAX)) begin
      return RELIABILITY_MAX;
    end
    return rounded[RELIABILITY_W-1:0];
  endfunction

  // Fields that other units consume, and valids that only the assertions read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_p2_tag, i_bank_cfg, i_info, i_beat.first, conj_valid, recip_valid,
                       power_log_valid, gain_log_valid, noise_log_valid};

`ifndef SYNTHESIS
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[RECIP_AT] |-> recip_valid);
  a_cmult_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[CMULT_AT] |-> conj_valid);
  a_power_log_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LOG_AT] |-> power_log_valid && noise_log_valid);
  a_gain_log_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LOG_AT-1] |-> gain_log_valid);
  a_level_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r != '0 |=> level_r != '0);
  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
