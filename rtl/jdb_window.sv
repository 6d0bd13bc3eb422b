// FFT window placement and symbol numbering for one channel. When acquisition reports a
// boundary, we put the first window start at boundary + L - B and step it forward by whole
// symbols until it lies ahead of the sample count. From then on it advances by N + L per
// symbol and is never adjusted. Each window samples the next bank and the input buffer's
// room at its first sample, then either writes N samples with a tag or is dropped whole.
module jdb_window
  import jdb_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input iq16_t i_sample,
    input logic [GEN_W-1:0] i_nco_gen,
    input chan_state_e i_state,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic i_acq_found,
    input acq_result_t i_acq_result,
    input logic i_next_bank,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_inbuf_room,
    output logic o_sym_start,
    output frame_tag_t o_sym_tag,
    output sym_num_t o_next_symbol,
    output logic o_wr_valid,
    output iq16_t o_wr_sample,
    output logic o_wr_first,
    output logic o_wr_last,
    output frame_tag_t o_wr_tag,
    output logic o_window_drop,
    output fft_mode_e o_next_mode
);

  localparam int PERIOD_W = IDX_W + 1;
  localparam int OFFSET_W = PREFIX_W + 1;

  typedef enum logic [1:0] {
    SCHED_IDLE  = 2'd0,
    SCHED_LOAD  = 2'd1,
    SCHED_ALIGN = 2'd2,
    SCHED_RUN   = 2'd3
  } sched_state_e;

  sched_state_e sched_r;
  sched_state_e sched_nxt;
  sample_count_t count_r;
  chan_state_e state_prev_r;
  logic search_entry;

  // Schedule
  fft_mode_e mode_r;
  sample_count_t boundary_r;
  logic signed [OFFSET_W-1:0] offset_r;
  logic [PERIOD_W-1:0] period_r;
  sample_count_t start_r;
  sample_count_t start_nxt;
  sample_count_t start_ahead;
  sample_count_t start_step;
  logic ahead;

  // Window
  logic at_start;
  logic win_open;
  logic win_active_r;
  logic [IDX_W-1:0] win_left_r;
  sym_num_t symbol_r;
  bank_cfg_t start_cfg;
  frame_tag_t tag_nxt;
  frame_tag_t tag_r;

  // Sample count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Return to search drops the schedule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r <= CH_SEARCH;
    end else begin
      state_prev_r <= i_state;
    end
  end

  assign search_entry = (i_state == CH_SEARCH) && (state_prev_r != CH_SEARCH);

  // Schedule arithmetic
  assign start_ahead = start_r - count_r;
  assign ahead = !start_ahead[COUNT_W-1] && (start_ahead != '0);
  assign start_step = start_r + sample_count_t'(period_r);
  assign at_start = (sched_r == SCHED_RUN) && i_valid && (count_r == start_r);

  always_comb begin
    sched_nxt = sched_r;
    start_nxt = start_r;
    case (sched_r)
      SCHED_IDLE: begin
      end
      SCHED_LOAD: begin
        start_nxt = boundary_r + sample_count_t'(offset_r);
        sched_nxt = SCHED_ALIGN;
      end
      SCHED_ALIGN: begin
        if (ahead) begin
          sched_nxt = SCHED_RUN;
        end else begin
          start_nxt = start_step;
        end
      end
      SCHED_RUN: begin
        if (at_start) begin
          start_nxt = start_step;
        end
      end
      default: begin
        sched_nxt = SCHED_IDLE;
      end
    endcase
    if (search_entry) begin
      sched_nxt = SCHED_IDLE;
    end
    if (i_acq_found && (i_state == CH_SEARCH)) begin
      sched_nxt = SCHED_LOAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_r <= SCHED_IDLE;
      mode_r  <= FFT_4K;
    end else begin
      sched_r <= sched_nxt;
      if (i_acq_found && (i_state == CH_SEARCH)) begin
        mode_r <= i_acq_result.mode;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
      boundary_r <= '0;
      offset_r <= '0;
      period_r <= '0;
    end else begin
      start_r <= start_nxt;
      if (i_acq_found && (i_state == CH_SEARCH)) begin
        boundary_r <= i_acq_result.boundary;
        offset_r <= OFFSET_W'(i_acq_result.prefix) - OFFSET_W'(i_bank_cfg[i_next_bank].backoff);
        period_r <= ((i_acq_result.mode == FFT_8K) ? PERIOD_W'(N_MAX) : PERIOD_W'(N_MIN))
            + PERIOD_W'(i_acq_result.prefix);
      end
    end
  end

  // Window start
  // A start slot that falls in search, or inside a window still finishing, passes unused.
  assign win_open  = at_start && (i_state != CH_SEARCH) && !win_active_r;
  assign start_cfg = i_bank_cfg[i_next_bank];

  always_comb begin
    tag_nxt = '0;
    tag_nxt.channel = 1'(CHANNEL);
    tag_nxt.epoch = i_epoch;
    tag_nxt.symbol = symbol_r;
    tag_nxt.mode = mode_r;
    tag_nxt.scale = start_cfg.scale;
    tag_nxt.cfg_bank = i_next_bank;
    tag_nxt.backoff = start_cfg.backoff;
    tag_nxt.nco_gen = i_nco_gen;
    tag_nxt.cut = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_r <= '0;
      win_active_r <= 1'b0;
      win_left_r <= '0;
      o_sym_start <= 1'b0;
      o_window_drop <= 1'b0;
      o_wr_valid <= 1'b0;
      o_wr_first <= 1'b0;
      o_wr_last <= 1'b0;
    end else begin
      o_sym_start <= 1'b0;
      o_window_drop <= 1'b0;
      o_wr_valid <= 1'b0;
      o_wr_first <= 1'b0;
      o_wr_last <= 1'b0;
      if (win_open) begin
        symbol_r <= symbol_r + 1'b1;
        if (i_inbuf_room) begin
          o_sym_start  <= 1'b1;
          o_wr_valid   <= 1'b1;
          o_wr_first   <= 1'b1;
          win_active_r <= 1'b1;
          win_left_r   <= (mode_r == FFT_8K) ? IDX_W'(N_MAX - 1) : IDX_W'(N_MIN - 1);
        end else begin
          o_window_drop <= 1'b1;
        end
      end else if (win_active_r && i_valid) begin
        o_wr_valid <= 1'b1;
        win_left_r <= win_left_r - 1'b1;
        if (win_left_r == IDX_W'(1)) begin
          o_wr_last <= 1'b1;
          win_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_wr_sample <= i_sample;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (win_open) begin
      tag_r <= tag_nxt;
    end
  end

  assign o_sym_tag = tag_r;
  assign o_wr_tag = tag_r;
  assign o_next_symbol = symbol_r;
  assign o_next_mode = mode_r;

  // The carrier offset and metric of the result go to the loops and status, and only the
  // scale and backoff of the bank are read here
  logic unused_ok;
  assign unused_ok = &{1'b0, i_acq_result.cfo_angle, i_acq_result.metric, start_cfg};

`ifndef SYNTHESIS
  // Samples written since the window's first, counted apart from the window's own counter
  logic written_open_r;
  logic [IDX_W:0] written_r;
  fft_mode_e written_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_open_r <= 1'b0;
      written_r <= '0;
    end else if (o_wr_valid) begin
      written_open_r <= !o_wr_last;
      written_r <= o_wr_first ? (IDX_W + 1)'(1) : written_r + 1'b1;
    end
    if (o_wr_first) begin
      written_mode_r <= o_wr_tag.mode;
    end
  end

  a_windows_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_first |-> !written_open_r);

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_last && !o_wr_first |-> int'(written_r) + 1 ==
                   ((written_mode_r == FFT_8K) ? N_MAX : N_MIN));

  // Window countdown bound
  a_left_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_active_r |-> win_left_r != '0);

  a_start_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sched_r == SCHED_RUN) && !at_start && !search_entry && !i_acq_found |=> $stable(
      start_r
  ));
`endif

endmodule
