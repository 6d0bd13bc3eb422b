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
    input logic [31:0] i_wdata,
    output logic o_ok,
    output logic [31:0] o_rdata,
    output live_cfg_t o_live,
    output commit_req_t o_commit,
    output logic o_chan_rst,
    input chan_status_t i_status,
    input chan_events_t i_events,
    output logic o_int_pending
);

  localparam int NUM_EVENTS = 12;
  localparam int EV_MER_LOW = 11;
  localparam int WORD_W = 8;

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

  // Reset values of the live settings. The loop gains are set for the longest symbol (8K
  // with the 1,024 prefix), where a fixed gain removes the largest share of the error per
  // symbol, so shorter symbols keep their stability margin and track more slowly.
  localparam logic [15:0] CAR_KI_ACQ_RESET = 16'd910;
  localparam logic [15:0] CAR_KI_TRACK_RESET = 16'd182;
  localparam logic [15:0] TIM_KP_ACQ_RESET = 16'd9830;
  localparam logic [15:0] TIM_KI_ACQ_RESET = 16'd9;
  localparam logic [15:0] TIM_KP_TRACK_RESET = 16'd5243;
  localparam logic [15:0] TIM_KI_TRACK_RESET = 16'd4;
  localparam logic [15:0] LOCK_THRESHOLD_RESET = 16'h2000;
  localparam logic [PREFIX_W-1:0] CAND_RESET[CAND_MAX] = '{
      11'd192,
      11'd256,
      11'd512,
      11'd768,
      11'd1024,
      11'd0,
      11'd0,
      11'd0
  };

  logic [WORD_W-1:0] word;
  logic [2:0] cand_sel;
  logic [3:0] counter_sel;
  logic is_cand;
  logic is_counter;

  assign word = i_addr[9:2];
  assign cand_sel = 3'(word - W_CAND_FIRST);
  assign counter_sel = 4'(word - W_COUNTER_FIRST);
  assign is_cand = (word >= W_CAND_FIRST) && (word <= W_CAND_LAST);
  assign is_counter = (word >= W_COUNTER_FIRST) && (word <= W_COUNTER_LAST);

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
  logic [SYM_W-1:0] commit_symbol_r;
  commit_req_t commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      live_r.blind <= 1'b1;
      live_r.cand_count <= 4'd5;
      for (int i = 0; i < CAND_MAX; i++) begin
        live_r.cand_prefix[i] <= CAND_RESET[i];
      end
      live_r.acq_threshold <= 16'h4000;
      live_r.acq_confirm <= 4'd3;
      live_r.car_ki_acq <= CAR_KI_ACQ_RESET;
      live_r.car_ki_track <= CAR_KI_TRACK_RESET;
      live_r.tim_kp_acq <= TIM_KP_ACQ_RESET;
      live_r.tim_ki_acq <= TIM_KI_ACQ_RESET;
      live_r.tim_kp_track <= TIM_KP_TRACK_RESET;
      live_r.tim_ki_track <= TIM_KI_TRACK_RESET;
      live_r.gear_count <= 8'd16;
      live_r.lock_threshold <= LOCK_THRESHOLD_RESET;
      live_r.lock_confirm <= 4'd2;
      live_r.max_corrections <= 8'd4;
      live_r.fit_threshold <= 16'h2000;
      live_r.loss_count <= 4'd4;
      mer_threshold_r <= '0;
      chan_rst_r <= 1'b0;
      commit_symbol_r <= '0;
    end else if (wr_en) begin
      if (is_cand) begin
        live_r.cand_prefix[cand_sel] <= i_wdata[PREFIX_W-1:0];
      end
      unique case (word)
        W_CTRL: begin
          live_r.enable <= i_wdata[0];
          live_r.blind  <= i_wdata[1];
          live_r.couple <= i_wdata[2];
        end
        W_CHAN_RESET: begin
          chan_rst_r <= i_wdata[0];
        end
        W_ACQ: begin
          live_r.acq_threshold <= i_wdata[15:0];
          live_r.acq_confirm <= i_wdata[19:16];
          live_r.cand_count <= i_wdata[27:24];
        end
        W_CAR_GAIN_ACQ: begin
          live_r.car_kp_acq <= i_wdata[15:0];
          live_r.car_ki_acq <= i_wdata[31:16];
        end
        W_CAR_GAIN_TRACK: begin
          live_r.car_kp_track <= i_wdata[15:0];
          live_r.car_ki_track <= i_wdata[31:16];
        end
        W_TIM_GAIN_ACQ: begin
          live_r.tim_kp_acq <= i_wdata[15:0];
          live_r.tim_ki_acq <= i_wdata[31:16];
        end
        W_TIM_GAIN_TRACK: begin
          live_r.tim_kp_track <= i_wdata[15:0];
          live_r.tim_ki_track <= i_wdata[31:16];
        end
        W_GEAR: begin
          live_r.gear_count <= i_wdata[7:0];
        end
        W_COUPLE_RATIO: begin
          live_r.couple_ratio <= i_wdata;
        end
        W_LOCK: begin
          live_r.lock_threshold <= i_wdata[15:0];
          live_r.lock_confirm <= i_wdata[19:16];
          live_r.max_corrections <= i_wdata[31:24];
        end
        W_LOSS: begin
          live_r.fit_threshold <= i_wdata[15:0];
          live_r.loss_count <= i_wdata[19:16];
        end
        W_MER_THRESHOLD: begin
          mer_threshold_r <= i_wdata[15:0];
        end
        W_COMMIT: begin
          commit_symbol_r <= i_wdata[SYM_W-1:0];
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
      commit_r.commit <= wr_en && (word == W_COMMIT) && i_wdata[16] && !i_wdata[17];
      commit_r.cancel <= wr_en && (word == W_COMMIT) && i_wdata[17];
      commit_r.symbol <= i_wdata[SYM_W-1:0];
    end
  end

  assign o_live = live_r;
  assign o_commit = commit_r;
  assign o_chan_rst = chan_rst_r;

  // Event counters, saturating, cleared by any write
  logic [NUM_EVENTS-1:0][31:0] counter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (wr_en && is_counter && (counter_sel == 4'(e))) begin
          counter_r[e] <= 32'(events[e]);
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

  assign int_clear = (wr_en && (word == W_INT_STATUS)) ? i_wdata[NUM_EVENTS-1:0] : '0;
  assign mer_counter_clear = wr_en && is_counter && (counter_sel == 4'(EV_MER_LOW));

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
        int_enable_r <= i_wdata[NUM_EVENTS-1:0];
      end
    end
  end

  assign o_int_pending = |(int_status_r & int_enable_r);

  // Read data
  always_comb begin
    o_rdata = '0;
    if (is_cand) begin
      o_rdata[PREFIX_W-1:0] = live_r.cand_prefix[cand_sel];
    end else if (is_counter) begin
      o_rdata = counter_r[counter_sel];
    end else begin
      unique case (word)
        W_CTRL: o_rdata[2:0] = {live_r.couple, live_r.blind, live_r.enable};
        W_CHAN_RESET: o_rdata[0] = chan_rst_r;
        W_ACQ: begin
          o_rdata[15:0]  = live_r.acq_threshold;
          o_rdata[19:16] = live_r.acq_confirm;
          o_rdata[27:24] = live_r.cand_count;
        end
        W_CAR_GAIN_ACQ: o_rdata = {live_r.car_ki_acq, live_r.car_kp_acq};
        W_CAR_GAIN_TRACK: o_rdata = {live_r.car_ki_track, live_r.car_kp_track};
        W_TIM_GAIN_ACQ: o_rdata = {live_r.tim_ki_acq, live_r.tim_kp_acq};
        W_TIM_GAIN_TRACK: o_rdata = {live_r.tim_ki_track, live_r.tim_kp_track};
        W_GEAR: o_rdata[7:0] = live_r.gear_count;
        W_COUPLE_RATIO: o_rdata = live_r.couple_ratio;
        W_LOCK: begin
          o_rdata[15:0]  = live_r.lock_threshold;
          o_rdata[19:16] = live_r.lock_confirm;
          o_rdata[31:24] = live_r.max_corrections;
        end
        W_LOSS: begin
          o_rdata[15:0]  = live_r.fit_threshold;
          o_rdata[19:16] = live_r.loss_count;
        end
        W_COMMIT: o_rdata[SYM_W-1:0] = commit_symbol_r;
        W_COMMIT_STATUS: begin
          o_rdata[0] = i_status.commit.pending;
          o_rdata[1] = i_status.commit.applied;
          o_rdata[2] = i_status.commit.late;
          o_rdata[3] = i_status.commit.shadow_locked;
          o_rdata[4] = i_status.commit.active_bank;
        end
        W_STATE: begin
          o_rdata[2:0]   = i_status.state;
          o_rdata[7:4]   = i_status.epoch;
          o_rdata[12:8]  = i_status.int_offset;
          o_rdata[24:16] = i_status.sp_phase;
        end
        W_ACQ_RESULT: begin
          o_rdata[PREFIX_W-1:0] = i_status.acq.prefix;
          o_rdata[16] = i_status.acq.mode;
        end
        W_ACQ_BOUNDARY: o_rdata[COUNT_W-1:0] = i_status.acq.boundary;
        W_ACQ_CFO: o_rdata = {i_status.acq.metric, i_status.acq.cfo_angle};
        W_NCO_FREQ: o_rdata = i_status.nco_freq;
        W_RESAMPLER_STEP: o_rdata = i_status.resampler_step;
        W_MER: o_rdata[15:0] = mer_r;
        W_MER_THRESHOLD: o_rdata[15:0] = mer_threshold_r;
        W_FIT_PHASE: o_rdata = i_status.fit_phase;
        W_FIT_DELAY: o_rdata = i_status.fit_delay;
        W_WINDOW_ALIGN: o_rdata = i_status.window_align;
        W_INT_STATUS: o_rdata[NUM_EVENTS-1:0] = int_status_r;
        W_INT_ENABLE: o_rdata[NUM_EVENTS-1:0] = int_enable_r;
        default: begin
        end
      endcase
    end
  end

  // Word-aligned decode ignores the byte lanes
  logic unused_ok;
  assign unused_ok = &{1'b0, i_addr[1:0]};

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr && i_rd));
  a_mer_low_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int_set[EV_MER_LOW] |=> counter_r[EV_MER_LOW] == 32'd1);
`endif

endmodule
