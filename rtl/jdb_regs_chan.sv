// Register page of one channel below the table window: live settings, commit, status,
// event counters and interrupt bits. The AXI4-Lite slave hands it one decoded access at a
// time and takes the response flag back in the same cycle.
module jdb_regs_chan
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr,
    input logic i_rd,
    input logic [9:0] i_addr,
    input logic [REG_WORD_W-1:0] i_wdata,
    output logic o_ok,
    output logic [REG_WORD_W-1:0] o_rdata,
    output live_cfg_t o_live,
    output commit_req_t o_commit,
    output logic o_chan_rst,
    input chan_status_t i_status,
    input chan_events_t i_events,
    output logic o_int_pending
);

  localparam int DATA_W = REG_WORD_W;
  localparam int BYTE_SEL_W = 2;
  localparam int WORD_W = $bits(i_addr) - BYTE_SEL_W;
  localparam int NUM_EVENTS = 12;
  localparam int EV_MER_LOW = 11;
  localparam int CAND_SEL_W = $clog2(CAND_MAX);
  localparam int COUNTER_SEL_W = $clog2(NUM_EVENTS);

  // Word offsets
  localparam logic [WORD_W-1:0] W_CTRL = 8'h00;
  localparam logic [WORD_W-1:0] W_CHAN_RESET = 8'h01;
  localparam logic [WORD_W-1:0] W_ACQ = 8'h02;
  localparam logic [WORD_W-1:0] W_CAND_FIRST = 8'h04;
  localparam logic [WORD_W-1:0] W_CAND_LAST = 8'h0B;
  localparam logic [WORD_W-1:0] W_CAR_GAIN_ACQ = 8'h0C;
  localparam logic [WORD_W-1:0] W_CAR_GAIN_TRACK = 8'h0D;
  localparam logic [WORD_W-1:0] W_TIM_GAIN_ACQ = 8'h0E;
  localparam logic [WORD_W-1:0] W_TIM_GAIN_TRACK = 8'h0F;
  localparam logic [WORD_W-1:0] W_GEAR = 8'h10;
  localparam logic [WORD_W-1:0] W_COUPLE_RATIO = 8'h11;
  localparam logic [WORD_W-1:0] W_LOCK = 8'h12;
  localparam logic [WORD_W-1:0] W_LOSS = 8'h13;
  localparam logic [WORD_W-1:0] W_MER_THRESHOLD = 8'h14;
  localparam logic [WORD_W-1:0] W_COMMIT = 8'h40;
  localparam logic [WORD_W-1:0] W_COMMIT_STATUS = 8'h41;
  localparam logic [WORD_W-1:0] W_STATE = 8'h44;
  localparam logic [WORD_W-1:0] W_ACQ_RESULT = 8'h45;
  localparam logic [WORD_W-1:0] W_ACQ_BOUNDARY = 8'h46;
  localparam logic [WORD_W-1:0] W_ACQ_CFO = 8'h47;
  localparam logic [WORD_W-1:0] W_NCO_FREQ = 8'h48;
  localparam logic [WORD_W-1:0] W_RESAMPLER_STEP = 8'h49;
  localparam logic [WORD_W-1:0] W_MER = 8'h4A;
  localparam logic [WORD_W-1:0] W_FIT_PHASE = 8'h4B;
  localparam logic [WORD_W-1:0] W_FIT_DELAY = 8'h4C;
  localparam logic [WORD_W-1:0] W_WINDOW_ALIGN = 8'h4D;
  localparam logic [WORD_W-1:0] W_COUNTER_FIRST = 8'h50;
  localparam logic [WORD_W-1:0] W_COUNTER_LAST = 8'h5B;
  localparam logic [WORD_W-1:0] W_INT_STATUS = 8'h60;
  localparam logic [WORD_W-1:0] W_INT_ENABLE = 8'h61;

  // Register fields, most significant first. Reserved fields are named by their top bit,
  // and the union below only elaborates while every layout is exactly one word.
  typedef struct packed {
    logic [28:0] reserved_31;
    logic couple;
    logic blind;
    logic enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [30:0] reserved_31;
    logic reset;
  } chan_reset_reg_t;

  typedef struct packed {
    logic [3:0]  reserved_31;
    logic [3:0]  cand_count;
    logic [3:0]  reserved_23;
    logic [3:0]  confirm;
    logic [15:0] threshold;
  } acq_reg_t;

  typedef struct packed {
    logic [DATA_W-PREFIX_W-1:0] reserved_31;
    logic [PREFIX_W-1:0] prefix;
  } cand_reg_t;

  typedef struct packed {
    logic [15:0] ki;
    logic [15:0] kp;
  } gain_reg_t;

  typedef struct packed {
    logic [23:0] reserved_31;
    logic [7:0]  count;
  } gear_reg_t;

  typedef struct packed {
    logic [7:0]  max_corrections;
    logic [3:0]  reserved_23;
    logic [3:0]  confirm;
    logic [15:0] threshold;
  } lock_reg_t;

  typedef struct packed {
    logic [11:0] reserved_31;
    logic [3:0]  count;
    logic [15:0] fit_threshold;
  } loss_reg_t;

  // MER and MER_THRESHOLD, in quarter decibels
  typedef struct packed {
    logic [15:0] reserved_31;
    logic [15:0] quarter_db;
  } mer_reg_t;

  typedef struct packed {
    logic [DATA_W-SYM_W-3:0] reserved_31;
    logic cancel;
    logic commit;
    sym_num_t symbol;
  } commit_reg_t;

  typedef struct packed {
    logic [26:0] reserved_31;
    logic active_bank;
    logic shadow_locked;
    logic late;
    logic applied;
    logic pending;
  } commit_status_reg_t;

  typedef struct packed {
    logic [15-SP_POS_W:0] reserved_31;
    logic [SP_POS_W-1:0] sp_phase;
    logic [2:0] reserved_15;
    logic signed [4:0] int_offset;
    logic [EPOCH_W-1:0] epoch;
    logic reserved_3;
    chan_state_e state;
  } state_reg_t;

  typedef struct packed {
    logic [14:0] reserved_31;
    fft_mode_e mode;
    logic [15-PREFIX_W:0] reserved_15;
    logic [PREFIX_W-1:0] prefix;
  } acq_result_reg_t;

  typedef struct packed {
    logic [DATA_W-COUNT_W-1:0] reserved_31;
    sample_count_t boundary;
  } acq_boundary_reg_t;

  typedef struct packed {
    logic [15:0] metric;
    turn16_t angle;
  } acq_cfo_reg_t;

  // INT_STATUS and INT_ENABLE, bit e for event e
  typedef struct packed {
    logic [DATA_W-NUM_EVENTS-1:0] reserved_31;
    logic [NUM_EVENTS-1:0] mask;
  } event_reg_t;

  typedef union packed {
    logic [DATA_W-1:0] word;
    ctrl_reg_t ctrl;
    chan_reset_reg_t chan_reset;
    acq_reg_t acq;
    cand_reg_t cand;
    gain_reg_t gain;
    gear_reg_t gear;
    lock_reg_t lock;
    loss_reg_t loss;
    mer_reg_t mer;
    commit_reg_t commit;
    commit_status_reg_t commit_status;
    state_reg_t state;
    acq_result_reg_t acq_result;
    acq_boundary_reg_t acq_boundary;
    acq_cfo_reg_t acq_cfo;
    event_reg_t events;
  } chan_reg_t;

  // Reset values of the live settings. The loop gains are set for the longest symbol (8K
  // with the 1,024 prefix), where a fixed gain removes the largest share of the error per
  // symbol, so shorter symbols keep their stability margin and track more slowly.
  localparam logic [15:0] ACQ_THRESHOLD_RESET = 16'h4000;
  localparam logic [3:0] ACQ_CONFIRM_RESET = 4'd3;
  localparam logic [3:0] CAND_COUNT_RESET = 4'd5;
  localparam logic [15:0] CAR_KI_ACQ_RESET = 16'd910;
  localparam logic [15:0] CAR_KI_TRACK_RESET = 16'd182;
  localparam logic [15:0] TIM_KP_ACQ_RESET = 16'd9830;
  localparam logic [15:0] TIM_KI_ACQ_RESET = 16'd9;
  localparam logic [15:0] TIM_KP_TRACK_RESET = 16'd5243;
  localparam logic [15:0] TIM_KI_TRACK_RESET = 16'd4;
  localparam logic [7:0] GEAR_COUNT_RESET = 8'd16;
  localparam logic [15:0] LOCK_THRESHOLD_RESET = 16'h2000;
  localparam logic [3:0] LOCK_CONFIRM_RESET = 4'd2;
  localparam logic [7:0] MAX_CORRECTIONS_RESET = 8'd4;
  localparam logic [15:0] FIT_THRESHOLD_RESET = 16'h2000;
  localparam logic [3:0] LOSS_COUNT_RESET = 4'd4;
  localparam logic [PREFIX_W-1:0] CAND_RESET[CAND_MAX] = '{
      PREFIX_W'(192),
      PREFIX_W'(256),
      PREFIX_W'(512),
      PREFIX_W'(768),
      PREFIX_W'(1024),
      PREFIX_W'(0),
      PREFIX_W'(0),
      PREFIX_W'(0)
  };

  logic [WORD_W-1:0] word;
  logic [CAND_SEL_W-1:0] cand_sel;
  logic [COUNTER_SEL_W-1:0] counter_sel;
  logic is_cand;
  logic is_counter;
  chan_reg_t wdata;

  assign word = i_addr[$bits(i_addr)-1:BYTE_SEL_W];
  assign cand_sel = CAND_SEL_W'(word - W_CAND_FIRST);
  assign counter_sel = COUNTER_SEL_W'(word - W_COUNTER_FIRST);
  assign is_cand = (word >= W_CAND_FIRST) && (word <= W_CAND_LAST);
  assign is_counter = (word >= W_COUNTER_FIRST) && (word <= W_COUNTER_LAST);
  assign wdata = i_wdata;

  // MER of the output symbols against the threshold
  logic [15:0] mer_threshold_r;
  logic [15:0] mer_r;
  logic mer_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mer_r <= '0;
      mer_low_r <= 1'b0;
    end else begin
      if (i_events.mer_ready) begin
        mer_r <= i_status.mer;
      end
      mer_low_r <= i_events.mer_ready && (i_status.mer < mer_threshold_r);
    end
  end

  // Events in register order
  logic [NUM_EVENTS-1:0] events;

  assign events = {
    mer_low_r,
    i_events.acq_found,
    i_events.int_correction,
    i_events.symbol_out,
    i_events.mode_mismatch,
    i_events.late_commit,
    i_events.fft_saturation,
    i_events.bank_collision,
    i_events.frame_cut,
    i_events.window_drop,
    i_events.loss_of_lock,
    i_events.lock
  };

  // Address decode
  logic writable;
  logic readable;

  always_comb begin
    writable = 1'b0;
    readable = 1'b0;
    if (is_cand || is_counter) begin
      writable = 1'b1;
      readable = 1'b1;
    end else begin
      unique case (word)
        W_CTRL, W_CHAN_RESET, W_ACQ, W_CAR_GAIN_ACQ, W_CAR_GAIN_TRACK, W_TIM_GAIN_ACQ,
        W_TIM_GAIN_TRACK, W_GEAR, W_COUPLE_RATIO, W_LOCK, W_LOSS, W_MER_THRESHOLD, W_COMMIT,
        W_INT_STATUS, W_INT_ENABLE: begin
          writable = 1'b1;
          readable = 1'b1;
        end
        W_COMMIT_STATUS, W_STATE, W_ACQ_RESULT, W_ACQ_BOUNDARY, W_ACQ_CFO, W_NCO_FREQ,
        W_RESAMPLER_STEP, W_MER, W_FIT_PHASE, W_FIT_DELAY, W_WINDOW_ALIGN: begin
          readable = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign o_ok = (i_wr && writable) || (i_rd && readable);

  logic wr_en;
  assign wr_en = i_wr && writable;

  // Live settings
  live_cfg_t live_r;
  logic chan_rst_r;
  sym_num_t commit_symbol_r;
  commit_req_t commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      live_r.blind <= 1'b1;
      live_r.cand_count <= CAND_COUNT_RESET;
      for (int i = 0; i < CAND_MAX; i++) begin
        live_r.cand_prefix[i] <= CAND_RESET[i];
      end
      live_r.acq_threshold <= ACQ_THRESHOLD_RESET;
      live_r.acq_confirm <= ACQ_CONFIRM_RESET;
      live_r.car_ki_acq <= CAR_KI_ACQ_RESET;
      live_r.car_ki_track <= CAR_KI_TRACK_RESET;
      live_r.tim_kp_acq <= TIM_KP_ACQ_RESET;
      live_r.tim_ki_acq <= TIM_KI_ACQ_RESET;
      live_r.tim_kp_track <= TIM_KP_TRACK_RESET;
      live_r.tim_ki_track <= TIM_KI_TRACK_RESET;
      live_r.gear_count <= GEAR_COUNT_RESET;
      live_r.lock_threshold <= LOCK_THRESHOLD_RESET;
      live_r.lock_confirm <= LOCK_CONFIRM_RESET;
      live_r.max_corrections <= MAX_CORRECTIONS_RESET;
      live_r.fit_threshold <= FIT_THRESHOLD_RESET;
      live_r.loss_count <= LOSS_COUNT_RESET;
      mer_threshold_r <= '0;
      chan_rst_r <= 1'b0;
      commit_symbol_r <= '0;
    end else if (wr_en) begin
      if (is_cand) begin
        live_r.cand_prefix[cand_sel] <= wdata.cand.prefix;
      end
      unique case (word)
        W_CTRL: begin
          live_r.enable <= wdata.ctrl.enable;
          live_r.blind  <= wdata.ctrl.blind;
          live_r.couple <= wdata.ctrl.couple;
        end
        W_CHAN_RESET: begin
          chan_rst_r <= wdata.chan_reset.reset;
        end
        W_ACQ: begin
          live_r.acq_threshold <= wdata.acq.threshold;
          live_r.acq_confirm <= wdata.acq.confirm;
          live_r.cand_count <= wdata.acq.cand_count;
        end
        W_CAR_GAIN_ACQ: begin
          live_r.car_kp_acq <= wdata.gain.kp;
          live_r.car_ki_acq <= wdata.gain.ki;
        end
        W_CAR_GAIN_TRACK: begin
          live_r.car_kp_track <= wdata.gain.kp;
          live_r.car_ki_track <= wdata.gain.ki;
        end
        W_TIM_GAIN_ACQ: begin
          live_r.tim_kp_acq <= wdata.gain.kp;
          live_r.tim_ki_acq <= wdata.gain.ki;
        end
        W_TIM_GAIN_TRACK: begin
          live_r.tim_kp_track <= wdata.gain.kp;
          live_r.tim_ki_track <= wdata.gain.ki;
        end
        W_GEAR: begin
          live_r.gear_count <= wdata.gear.count;
        end
        W_COUPLE_RATIO: begin
          live_r.couple_ratio <= wdata.word;
        end
        W_LOCK: begin
          live_r.lock_threshold <= wdata.lock.threshold;
          live_r.lock_confirm <= wdata.lock.confirm;
          live_r.max_corrections <= wdata.lock.max_corrections;
        end
        W_LOSS: begin
          live_r.fit_threshold <= wdata.loss.fit_threshold;
          live_r.loss_count <= wdata.loss.count;
        end
        W_MER_THRESHOLD: begin
          mer_threshold_r <= wdata.mer.quarter_db;
        end
        W_COMMIT: begin
          commit_symbol_r <= wdata.commit.symbol;
        end
        default: begin
        end
      endcase
    end
  end

  // Commit request, one cycle. A cancel in the same write suppresses the commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= '0;
    end else begin
      commit_r.commit <= wr_en && (word == W_COMMIT) && wdata.commit.commit && !wdata.commit.cancel;
      commit_r.cancel <= wr_en && (word == W_COMMIT) && wdata.commit.cancel;
      commit_r.symbol <= wdata.commit.symbol;
    end
  end

  assign o_live = live_r;
  assign o_commit = commit_r;
  assign o_chan_rst = chan_rst_r;

  // Event counters, saturating, cleared by any write
  logic [NUM_EVENTS-1:0][DATA_W-1:0] counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (wr_en && is_counter && (counter_sel == COUNTER_SEL_W'(e))) begin
          counter_r[e] <= DATA_W'(events[e]);
        end else if (events[e] && (counter_r[e] != '1)) begin
          counter_r[e] <= counter_r[e] + 1'b1;
        end
      end
    end
  end

  // Interrupt status and enable
  logic [NUM_EVENTS-1:0] int_status_r;
  logic [NUM_EVENTS-1:0] int_enable_r;
  logic [NUM_EVENTS-1:0] int_clear;
  logic [NUM_EVENTS-1:0] int_set;
  logic mer_counter_clear;

  assign int_clear = (wr_en && (word == W_INT_STATUS)) ? wdata.events.mask : '0;
  assign mer_counter_clear = wr_en && is_counter && (counter_sel == COUNTER_SEL_W'(EV_MER_LOW));

  // A run of low-MER symbols interrupts once, at the symbol that takes the counter to one,
  // so a poor link cannot raise an interrupt every symbol
  always_comb begin
    int_set = events;
    int_set[EV_MER_LOW] = mer_low_r && ((counter_r[EV_MER_LOW] == '0) || mer_counter_clear);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
    end else begin
      int_status_r <= (int_status_r & ~int_clear) | int_set;
      if (wr_en && (word == W_INT_ENABLE)) begin
        int_enable_r <= wdata.events.mask;
      end
    end
  end

  assign o_int_pending = |(int_status_r & int_enable_r);

  // Read data
  chan_reg_t rdata;

  always_comb begin
    rdata = '0;
    if (is_cand) begin
      rdata.cand.prefix = live_r.cand_prefix[cand_sel];
    end else if (is_counter) begin
      rdata.word = counter_r[counter_sel];
    end else begin
      unique case (word)
        W_CTRL: begin
          rdata.ctrl.enable = live_r.enable;
          rdata.ctrl.blind  = live_r.blind;
          rdata.ctrl.couple = live_r.couple;
        end
        W_CHAN_RESET:     rdata.chan_reset.reset = chan_rst_r;
        W_ACQ: begin
          rdata.acq.threshold  = live_r.acq_threshold;
          rdata.acq.confirm    = live_r.acq_confirm;
          rdata.acq.cand_count = live_r.cand_count;
        end
        W_CAR_GAIN_ACQ: begin
          rdata.gain.kp = live_r.car_kp_acq;
          rdata.gain.ki = live_r.car_ki_acq;
        end
        W_CAR_GAIN_TRACK: begin
          rdata.gain.kp = live_r.car_kp_track;
          rdata.gain.ki = live_r.car_ki_track;
        end
        W_TIM_GAIN_ACQ: begin
          rdata.gain.kp = live_r.tim_kp_acq;
          rdata.gain.ki = live_r.tim_ki_acq;
        end
        W_TIM_GAIN_TRACK: begin
          rdata.gain.kp = live_r.tim_kp_track;
          rdata.gain.ki = live_r.tim_ki_track;
        end
        W_GEAR:           rdata.gear.count = live_r.gear_count;
        W_COUPLE_RATIO:   rdata.word = live_r.couple_ratio;
        W_LOCK: begin
          rdata.lock.threshold       = live_r.lock_threshold;
          rdata.lock.confirm         = live_r.lock_confirm;
          rdata.lock.max_corrections = live_r.max_corrections;
        end
        W_LOSS: begin
          rdata.loss.fit_threshold = live_r.fit_threshold;
          rdata.loss.count         = live_r.loss_count;
        end
        W_COMMIT:         rdata.commit.symbol = commit_symbol_r;
        W_COMMIT_STATUS: begin
          rdata.commit_status.pending       = i_status.commit.pending;
          rdata.commit_status.applied       = i_status.commit.applied;
          rdata.commit_status.late          = i_status.commit.late;
          rdata.commit_status.shadow_locked = i_status.commit.shadow_locked;
          rdata.commit_status.active_bank   = i_status.commit.active_bank;
        end
        W_STATE: begin
          rdata.state.state      = i_status.state;
          rdata.state.epoch      = i_status.epoch;
          rdata.state.int_offset = i_status.int_offset;
          rdata.state.sp_phase   = i_status.sp_phase;
        end
        W_ACQ_RESULT: begin
          rdata.acq_result.prefix = i_status.acq.prefix;
          rdata.acq_result.mode   = i_status.acq.mode;
        end
        W_ACQ_BOUNDARY:   rdata.acq_boundary.boundary = i_status.acq.boundary;
        W_ACQ_CFO: begin
          rdata.acq_cfo.angle  = i_status.acq.cfo_angle;
          rdata.acq_cfo.metric = i_status.acq.metric;
        end
        W_NCO_FREQ:       rdata.word = i_status.nco_freq;
        W_RESAMPLER_STEP: rdata.word = i_status.resampler_step;
        W_MER:            rdata.mer.quarter_db = mer_r;
        W_MER_THRESHOLD:  rdata.mer.quarter_db = mer_threshold_r;
        W_FIT_PHASE:      rdata.word = i_status.fit_phase;
        W_FIT_DELAY:      rdata.word = i_status.fit_delay;
        W_WINDOW_ALIGN:   rdata.word = i_status.window_align;
        W_INT_STATUS:     rdata.events.mask = int_status_r;
        W_INT_ENABLE:     rdata.events.mask = int_enable_r;
        default: begin
        end
      endcase
    end
  end

  assign o_rdata = rdata;

  // Word-aligned decode ignores the byte lanes
  logic unused_ok;
  assign unused_ok = &{1'b0, i_addr[BYTE_SEL_W-1:0]};

  // The register map fixes the STATE field, and INT_SEARCH sets the status width
  if ($bits(i_status.int_offset) != $bits(rdata.state.int_offset)) begin : g_bad_offset_field
    $error("jdb_regs_chan: the integer offset does not match its STATE field");
  end

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr && i_rd));

  a_commit_or_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_r.commit && commit_r.cancel));

  a_mer_low_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int_set[EV_MER_LOW] |=> counter_r[EV_MER_LOW] == DATA_W'(1));
`endif

endmodule
