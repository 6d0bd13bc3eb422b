// Table banks of one channel. We keep two copies of the scalars, CP list, exclusion bitmap
// and estimator coefficients, count the symbols in flight on each, and swap them on a commit.
// The window tags each symbol with o_next_bank, so a commit applies when a tagged symbol
// starts, and the shadow stays locked until the old bank has drained. Tables and the active
// bank sit in the global reset scope, the counts, commit and pattern phase in the channel scope.
module jdb_map
  import jdb_pkg::*;
#(
    localparam int COEF_W = 18
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst_n,
    input chan_state_e i_state,
    input tbus_req_t i_tbus,
    output tbus_rsp_t o_tbus,
    input commit_req_t i_commit,
    output commit_status_t o_commit_status,
    output logic o_late,
    output logic o_mode_change,
    output bank_cfg_t [1:0] o_bank_cfg,
    output logic o_next_bank,
    input sym_num_t i_next_symbol,
    input logic i_sym_start,
    input frame_tag_t i_sym_tag,
    input logic i_sym_done,
    input logic i_sym_done_bank,
    input logic i_cp_rd_en,
    input logic i_cp_rd_bank,
    input logic [CP_PTR_W-1:0] i_cp_rd_ptr,
    output sc_index_t o_cp_rd_index,
    output logic o_cp_rd_ref,
    output logic o_cp_rd_excluded,
    input logic i_coef_rd_en,
    input logic i_coef_rd_bank,
    input logic [MAP_ADDR_W-1:0] i_coef_rd_addr,
    output logic signed [COEF_W-1:0] o_coef_rd_data,
    input logic i_p2_start,
    input frame_tag_t i_p2_tag,
    input p2_beat_t i_p2_issue,
    output sc_info_t o_p2_info,
    input logic i_sp_phase_valid,
    input logic [SP_POS_W-1:0] i_sp_phase
);

  localparam int WORDS = MAP_WORDS;
  localparam int WORD_ADDR_W = MAP_ADDR_W;
  // Table bus: byte address of 32-bit words, one 1 KB page per table
  localparam int BYTE_SEL_W = $clog2(MAP_WORD_W / 8);
  localparam int TB_WORD_W = TBUS_ADDR_W - BYTE_SEL_W;
  localparam int TB_PAGE_LSB = WORD_ADDR_W + BYTE_SEL_W;
  localparam int TB_PAGE_W = TBUS_ADDR_W - TB_PAGE_LSB;
  localparam int TB_DATA_W = $bits(i_tbus.wdata);
  localparam int CP_ENTRY_W = $clog2(CP_MAX);
  localparam int INFLIGHT_W = 5;
  localparam int PILOT_GAIN_W = 16;

  // Bank scalars after global reset
  localparam logic [PREFIX_W-1:0] PREFIX_RESET = PREFIX_W'(192);
  localparam logic [SP_POS_W-1:0] SP_SPACING_RESET = SP_POS_W'(128);
  localparam logic [7:0] SP_SHIFT_RESET = 8'd1;
  localparam logic [SP_POS_W-1:0] SP_PERIOD_RESET = SP_POS_W'(128);
  localparam logic [PILOT_GAIN_W-1:0] PILOT_GAIN_RESET = 16'h4000;

  // Table bus word addresses (byte offset / 4)
  localparam logic [TB_WORD_W-1:0] A_MODE = TB_WORD_W'('h100);
  localparam logic [TB_WORD_W-1:0] A_PREFIX = TB_WORD_W'('h101);
  localparam logic [TB_WORD_W-1:0] A_ROLLOFF = TB_WORD_W'('h102);
  localparam logic [TB_WORD_W-1:0] A_BACKOFF = TB_WORD_W'('h103);
  localparam logic [TB_WORD_W-1:0] A_SCALE = TB_WORD_W'('h104);
  localparam logic [TB_WORD_W-1:0] A_CP_COUNT = TB_WORD_W'('h105);
  localparam logic [TB_WORD_W-1:0] A_SP_PATTERN = TB_WORD_W'('h106);
  localparam logic [TB_WORD_W-1:0] A_SP_PHASE = TB_WORD_W'('h107);
  localparam logic [TB_WORD_W-1:0] A_PILOT_GAIN = TB_WORD_W'('h108);
  localparam logic [TB_WORD_W-1:0] A_PLC = TB_WORD_W'('h109);
  localparam logic [TB_WORD_W-1:0] A_CP_LFSR_POLY = TB_WORD_W'('h10A);
  localparam logic [TB_WORD_W-1:0] A_CP_LFSR_SEED = TB_WORD_W'('h10B);
  localparam logic [TB_WORD_W-1:0] A_CP_LFSR_LENGTH = TB_WORD_W'('h10C);
  localparam logic [TB_WORD_W-1:0] A_SP_LFSR_POLY = TB_WORD_W'('h10D);
  localparam logic [TB_WORD_W-1:0] A_SP_LFSR_SEED = TB_WORD_W'('h10E);
  localparam logic [TB_WORD_W-1:0] A_SP_LFSR_LENGTH = TB_WORD_W'('h10F);
  localparam logic [TB_WORD_W-1:0] A_EST = TB_WORD_W'('h110);
  localparam logic [TB_WORD_W-1:0] A_EST_AGE_LIMIT = TB_WORD_W'('h111);
  localparam logic [TB_WORD_W-1:0] A_TABLE_STATUS = TB_WORD_W'('h13F);
  localparam logic [TB_PAGE_W-1:0] A_CP_LIST_PAGE = TB_PAGE_W'('h02);
  localparam logic [TB_PAGE_W-1:0] A_EXCL_PAGE = TB_PAGE_W'('h04);
  localparam logic [TB_PAGE_W-1:0] A_COEF_PAGE = TB_PAGE_W'('h08);

  // Table words with more than one field, most significant first. Reserved fields are
  // named by their top bit.
  typedef struct packed {
    logic [30:0] reserved_31;
    fft_mode_e   mode;
  } mode_word_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] shift;
    logic [15-SP_POS_W:0] reserved_15;
    logic [SP_POS_W-1:0] spacing;
  } sp_pattern_word_t;

  typedef struct packed {
    logic [15-SP_POS_W:0] reserved_31;
    logic [SP_POS_W-1:0]  period;
    logic [15-SP_POS_W:0] reserved_15;
    logic [SP_POS_W-1:0]  offset;
  } sp_phase_word_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] width;
    logic [15-IDX_W:0] reserved_15;
    sc_index_t start;
  } plc_word_t;

  typedef struct packed {
    logic [15:0] reserved_31;
    logic [3:0]  noise_avg;
    logic [3:0]  avg_track;
    logic [3:0]  avg_acq;
    logic [3:0]  half;
  } est_word_t;

  typedef struct packed {
    logic [29:0] reserved_31;
    logic init_busy;
    logic expand_busy;
  } table_status_word_t;

  typedef struct packed {
    logic [13:0] reserved_31;
    logic excluded;
    logic reference_bit;
    logic [15-IDX_W:0] reserved_15;
    sc_index_t index;
  } cp_entry_word_t;

  typedef union packed {
    logic [TB_DATA_W-1:0] word;
    mode_word_t mode;
    sp_pattern_word_t sp_pattern;
    sp_phase_word_t sp_phase;
    plc_word_t plc;
    est_word_t est;
    table_status_word_t table_status;
    cp_entry_word_t cp_entry;
  } table_word_t;

  typedef enum logic [2:0] {
    TB_IDLE  = 3'd0,
    TB_RAM   = 3'd1,
    TB_RDATA = 3'd2,
    TB_RHOLD = 3'd3
  } tbus_state_e;

  // Reset values of a bank
  function automatic bank_cfg_t bank_reset();
    bank_cfg_t cfg;
    cfg = '0;
    cfg.mode = FFT_4K;
    cfg.prefix = PREFIX_RESET;
    cfg.scale = '1;
    cfg.sp_spacing = SP_SPACING_RESET;
    cfg.sp_shift = SP_SHIFT_RESET;
    cfg.sp_period = SP_PERIOD_RESET;
    cfg.pilot_gain = PILOT_GAIN_RESET;
    return cfg;
  endfunction

  // Active bank and the table sweep after global reset
  logic active_r;
  logic shadow;
  logic init_r;
  logic [WORD_ADDR_W-1:0] init_addr_r;

  assign shadow = !active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == WORD_ADDR_W'(WORDS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  // In-flight counts and commit, channel scope
  logic [1:0][INFLIGHT_W-1:0] inflight_r;
  logic pending_r;
  sym_num_t commit_symbol_r;
  logic search_seen_r;
  logic applied_r;
  logic late_r;
  logic late_pulse_r;
  logic mode_change_r;
  logic cancel_late_r;
  fft_mode_e run_mode_r;
  logic [PREFIX_W-1:0] run_prefix_r;
  logic apply;
  logic shadow_locked;
  logic expand_busy;
  logic searching;

  assign searching = (i_state == CH_SEARCH);
  assign apply = i_sym_start && (pending_r || cancel_late_r) && (i_sym_tag.cfg_bank == shadow);
  assign shadow_locked = pending_r || cancel_late_r || (inflight_r[shadow] != '0);
  assign o_next_bank = (pending_r && !expand_busy && (search_seen_r || searching || sym_reached(
      i_next_symbol, commit_symbol_r
  ))) ? shadow : active_r;

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        inflight_r[b] <= inflight_r[b] + INFLIGHT_W'(i_sym_start && (i_sym_tag.cfg_bank == 1'(b)))
            - INFLIGHT_W'(i_sym_done && (i_sym_done_bank == 1'(b)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      pending_r <= 1'b0;
      commit_symbol_r <= '0;
      search_seen_r <= 1'b0;
      applied_r <= 1'b0;
      late_r <= 1'b0;
      late_pulse_r <= 1'b0;
      mode_change_r <= 1'b0;
      cancel_late_r <= 1'b0;
    end else begin
      late_pulse_r  <= 1'b0;
      mode_change_r <= 1'b0;

      // A cancel in the cycle a window takes the shadow bank is too late, because that
      // symbol already carries the new bank
      cancel_late_r <= i_commit.cancel && pending_r && !apply && (o_next_bank == shadow);

      if (pending_r && searching) begin
        search_seen_r <= 1'b1;
      end

      // A cancel meeting the application is too late and is dropped
      if (apply) begin
        pending_r <= 1'b0;
        applied_r <= 1'b1;
        late_r <= search_seen_r || searching || (i_sym_tag.symbol != commit_symbol_r);
        late_pulse_r <= search_seen_r || searching || (i_sym_tag.symbol != commit_symbol_r);
        mode_change_r <= (o_bank_cfg[shadow].mode != run_mode_r) ||
            (o_bank_cfg[shadow].prefix != run_prefix_r);
      end else if (i_commit.cancel) begin
        pending_r <= 1'b0;
      end

      if (i_commit.commit && !i_commit.cancel) begin
        pending_r <= 1'b1;
        commit_symbol_r <= i_commit.symbol;
        search_seen_r <= searching;
        applied_r <= 1'b0;
        late_r <= 1'b0;
      end
    end
  end

  // Mode and prefix the windows run with. Acquisition takes them from the next bank, which
  // is the shadow while a commit waits in search, so that commit changes nothing when it
  // applies at the first window.
  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      run_mode_r   <= FFT_4K;
      run_prefix_r <= '0;
    end else if (searching) begin
      run_mode_r   <= o_bank_cfg[o_next_bank].mode;
      run_prefix_r <= o_bank_cfg[o_next_bank].prefix;
    end else if (apply) begin
      run_mode_r   <= o_bank_cfg[shadow].mode;
      run_prefix_r <= o_bank_cfg[shadow].prefix;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (apply && i_chan_rst_n) begin
      active_r <= shadow;
    end
  end

  assign o_late = late_pulse_r;
  assign o_mode_change = mode_change_r;
  assign o_commit_status.pending = pending_r;
  assign o_commit_status.applied = applied_r;
  assign o_commit_status.late = late_r;
  assign o_commit_status.shadow_locked = shadow_locked;
  assign o_commit_status.active_bank = active_r;

  // Bank scalars
  bank_cfg_t [1:0] cfg_r;

  assign o_bank_cfg = cfg_r;

  // CP lists with their expanded reference and exclusion bits
  logic [1:0][CP_MAX-1:0][IDX_W-1:0] cp_index_r;
  logic [1:0][CP_MAX-1:0] cp_ref_r;
  logic [1:0][CP_MAX-1:0] cp_excl_r;

  // Pointers past the list read as zero
  function automatic sc_index_t cp_read(input logic [CP_MAX-1:0][IDX_W-1:0] list,
                                        input logic [CP_PTR_W-1:0] ptr);
    return ptr[CP_PTR_W-1] ? '0 : list[ptr[CP_PTR_W-2:0]];
  endfunction

  // Exclusion bitmap and coefficient RAMs
  logic [1:0] excl_en;
  logic [1:0] excl_we;
  logic [1:0][WORD_ADDR_W-1:0] excl_addr;
  logic [1:0][MAP_WORD_W-1:0] excl_wdata;
  logic [1:0][MAP_WORD_W-1:0] excl_rdata;
  logic [1:0] coef_en;
  logic [1:0] coef_we;
  logic [1:0][WORD_ADDR_W-1:0] coef_addr;
  logic [1:0][COEF_W-1:0] coef_wdata;
  logic [1:0][COEF_W-1:0] coef_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    jdb_ram_sp #(
        .WIDTH(MAP_WORD_W),
        .DEPTH(WORDS)
    ) u_excl_ram (
        .i_clk  (i_clk),
        .i_en   (excl_en[b]),
        .i_we   (excl_we[b]),
        .i_addr (excl_addr[b]),
        .i_wdata(excl_wdata[b]),
        .o_rdata(excl_rdata[b])
    );

    jdb_ram_sp #(
        .WIDTH(COEF_W),
        .DEPTH(WORDS)
    ) u_coef_ram (
        .i_clk  (i_clk),
        .i_en   (coef_en[b]),
        .i_we   (coef_we[b]),
        .i_addr (coef_addr[b]),
        .i_wdata(coef_wdata[b]),
        .o_rdata(coef_rdata[b])
    );
  end

  // Pass-2 stream
  logic stream_cp_bank;
  logic [CP_PTR_W-1:0] stream_cp_ptr;
  logic stream_word_rd;
  logic stream_word_bank;
  logic [WORD_ADDR_W-1:0] stream_word_addr;
  logic sp_ok;
  logic [SP_POS_W-1:0] sp_residue;

  jdb_map_stream u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_chan_rst_n),
      .i_p2_start  (i_p2_start),
      .i_p2_tag    (i_p2_tag),
      .i_p2_issue  (i_p2_issue),
      .i_bank_cfg  (cfg_r),
      .i_sp_ok     (sp_ok),
      .i_sp_residue(sp_residue),
      .o_cp_bank   (stream_cp_bank),
      .o_cp_ptr    (stream_cp_ptr),
      .i_cp_index  (cp_read(cp_index_r[stream_cp_bank], stream_cp_ptr)),
      .o_word_rd   (stream_word_rd),
      .o_word_bank (stream_word_bank),
      .o_word_addr (stream_word_addr),
      .i_word_data (excl_rdata),
      .o_p2_info   (o_p2_info)
  );

  jdb_map_phase u_phase (
      .i_clk           (i_clk),
      .i_rst_n         (i_chan_rst_n),
      .i_state         (i_state),
      .i_bank_cfg      (cfg_r),
      .i_p2_start      (i_p2_start),
      .i_p2_tag        (i_p2_tag),
      .i_p2_first      (i_p2_issue.valid && i_p2_issue.first),
      .i_sp_phase_valid(i_sp_phase_valid),
      .i_sp_phase      (i_sp_phase),
      .o_sp_ok         (sp_ok),
      .o_sp_residue    (sp_residue)
  );

  // Reference expansion of the shadow
  logic expand_restart;
  logic [CP_PTR_W-1:0] expand_cp_ptr;
  logic expand_word_rd;
  logic [WORD_ADDR_W-1:0] expand_word_addr;
  logic expand_grant;
  logic expand_ref_wr;
  logic [CP_PTR_W-1:0] expand_ref_ptr;
  logic expand_ref_bit;
  logic expand_excl_wr;
  logic [CP_PTR_W-1:0] expand_excl_ptr;
  logic expand_excl_bit;
  logic expand_bank_r;

  assign expand_grant = !init_r && !(stream_word_rd && (stream_word_bank == shadow));

  jdb_map_expand u_expand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (expand_restart),
      .i_cfg       (cfg_r[shadow]),
      .o_cp_ptr    (expand_cp_ptr),
      .i_cp_index  (cp_read(cp_index_r[shadow], expand_cp_ptr)),
      .o_word_rd   (expand_word_rd),
      .o_word_addr (expand_word_addr),
      .i_word_grant(expand_grant),
      .i_word_data (excl_rdata[expand_bank_r]),
      .o_ref_wr    (expand_ref_wr),
      .o_ref_ptr   (expand_ref_ptr),
      .o_ref_bit   (expand_ref_bit),
      .o_excl_wr   (expand_excl_wr),
      .o_excl_ptr  (expand_excl_ptr),
      .o_excl_bit  (expand_excl_bit),
      .o_busy      (expand_busy)
  );

  // Resets to 1 because the shadow bank is 1 while the active bank register is in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expand_bank_r <= 1'b1;
    end else begin
      expand_bank_r <= shadow;
    end
  end

  // Table bus
  tbus_state_e tb_state_r;
  logic tb_bank_r;
  logic tb_write_r;
  logic tb_coef_r;
  logic [WORD_ADDR_W-1:0] tb_word_r;
  table_word_t tb_wdata_r;
  logic rsp_ack_r;
  logic rsp_err_r;
  table_word_t rsp_rdata_r;
  logic [TB_WORD_W-1:0] tb_word;
  logic [TB_PAGE_W-1:0] tb_page;
  logic [CP_ENTRY_W-1:0] tb_cp_entry;
  logic tb_is_scalar;
  logic tb_is_cp;
  logic tb_is_excl;
  logic tb_is_coef;
  logic tb_accept;
  logic tb_ram_go;
  table_word_t wdata;
  table_word_t scalar_rdata;
  table_word_t cp_rdata;
  bank_cfg_t shadow_cfg;

  assign tb_word = i_tbus.addr[TBUS_ADDR_W-1:BYTE_SEL_W];
  assign tb_page = i_tbus.addr[TBUS_ADDR_W-1:TB_PAGE_LSB];
  assign tb_cp_entry = tb_word[CP_ENTRY_W-1:0];
  assign tb_is_cp = (tb_page == A_CP_LIST_PAGE) && !tb_word[CP_ENTRY_W];
  assign tb_is_excl = (tb_page == A_EXCL_PAGE);
  assign tb_is_coef = (tb_page == A_COEF_PAGE);
  assign tb_accept = (tb_state_r == TB_IDLE) && i_tbus.valid && !rsp_ack_r && !init_r;
  assign wdata = i_tbus.wdata;
  assign shadow_cfg = cfg_r[shadow];

  // Scalar read and decode
  always_comb begin
    tb_is_scalar = 1'b1;
    scalar_rdata = '0;
    unique case (tb_word)
      A_MODE:           scalar_rdata.mode.mode = shadow_cfg.mode;
      A_PREFIX:         scalar_rdata.word[PREFIX_W-1:0] = shadow_cfg.prefix;
      A_ROLLOFF:        scalar_rdata.word[PREFIX_W-1:0] = shadow_cfg.rolloff;
      A_BACKOFF:        scalar_rdata.word[PREFIX_W-1:0] = shadow_cfg.backoff;
      A_SCALE:          scalar_rdata.word[SCALE_W-1:0] = shadow_cfg.scale;
      A_CP_COUNT:       scalar_rdata.word[CP_PTR_W-1:0] = shadow_cfg.cp_count;
      A_SP_PATTERN: begin
        scalar_rdata.sp_pattern.spacing = shadow_cfg.sp_spacing;
        scalar_rdata.sp_pattern.shift   = shadow_cfg.sp_shift;
      end
      A_SP_PHASE: begin
        scalar_rdata.sp_phase.offset = shadow_cfg.sp_offset;
        scalar_rdata.sp_phase.period = shadow_cfg.sp_period;
      end
      A_PILOT_GAIN:     scalar_rdata.word[PILOT_GAIN_W-1:0] = shadow_cfg.pilot_gain;
      A_PLC: begin
        scalar_rdata.plc.start = shadow_cfg.plc_start;
        scalar_rdata.plc.width = shadow_cfg.plc_width;
      end
      A_CP_LFSR_POLY:   scalar_rdata.word[PILOT_LFSR_W-1:0] = shadow_cfg.cp_lfsr.poly;
      A_CP_LFSR_SEED:   scalar_rdata.word[PILOT_LFSR_W-1:0] = shadow_cfg.cp_lfsr.seed;
      A_CP_LFSR_LENGTH: scalar_rdata.word[PILOT_LFSR_LEN_W-1:0] = shadow_cfg.cp_lfsr.length;
      A_SP_LFSR_POLY:   scalar_rdata.word[PILOT_LFSR_W-1:0] = shadow_cfg.sp_lfsr.poly;
      A_SP_LFSR_SEED:   scalar_rdata.word[PILOT_LFSR_W-1:0] = shadow_cfg.sp_lfsr.seed;
      A_SP_LFSR_LENGTH: scalar_rdata.word[PILOT_LFSR_LEN_W-1:0] = shadow_cfg.sp_lfsr.length;
      A_EST: begin
        scalar_rdata.est.half      = shadow_cfg.est_half;
        scalar_rdata.est.avg_acq   = shadow_cfg.est_avg_acq;
        scalar_rdata.est.avg_track = shadow_cfg.est_avg_track;
        scalar_rdata.est.noise_avg = shadow_cfg.est_noise_avg;
      end
      A_EST_AGE_LIMIT:  scalar_rdata.word[SYM_W-1:0] = shadow_cfg.est_age_limit;
      A_TABLE_STATUS: begin
        scalar_rdata.table_status.init_busy   = init_r;
        scalar_rdata.table_status.expand_busy = expand_busy;
      end
      default:          tb_is_scalar = 1'b0;
    endcase
  end

  // CP list entry read
  always_comb begin
    cp_rdata = '0;
    cp_rdata.cp_entry.index = cp_index_r[shadow][tb_cp_entry];
    cp_rdata.cp_entry.reference_bit = cp_ref_r[shadow][tb_cp_entry];
    cp_rdata.cp_entry.excluded = cp_excl_r[shadow][tb_cp_entry];
  end

  // Scalar and CP list writes, which restart the expansion where they can change it
  logic scalar_wr;
  logic cp_wr;

  assign scalar_wr = tb_accept && i_tbus.write && tb_is_scalar && !shadow_locked &&
      (tb_word != A_TABLE_STATUS);
  assign cp_wr = tb_accept && i_tbus.write && tb_is_cp && !shadow_locked;
  assign expand_restart = cp_wr ||
      (scalar_wr && (tb_word inside {A_CP_COUNT, A_CP_LFSR_POLY, A_CP_LFSR_SEED, A_CP_LFSR_LENGTH}))
      || (tb_ram_go && tb_write_r && !tb_coef_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r[0] <= bank_reset();
      cfg_r[1] <= bank_reset();
    end else if (scalar_wr) begin
      unique case (tb_word)
        A_MODE: cfg_r[shadow].mode <= wdata.mode.mode;
        A_PREFIX: cfg_r[shadow].prefix <= wdata.word[PREFIX_W-1:0];
        A_ROLLOFF: cfg_r[shadow].rolloff <= wdata.word[PREFIX_W-1:0];
        A_BACKOFF: cfg_r[shadow].backoff <= wdata.word[PREFIX_W-1:0];
        A_SCALE: cfg_r[shadow].scale <= wdata.word[SCALE_W-1:0];
        A_CP_COUNT: cfg_r[shadow].cp_count <= wdata.word[CP_PTR_W-1:0];
        A_SP_PATTERN: begin
          cfg_r[shadow].sp_spacing <= wdata.sp_pattern.spacing;
          cfg_r[shadow].sp_shift   <= wdata.sp_pattern.shift;
        end
        A_SP_PHASE: begin
          cfg_r[shadow].sp_offset <= wdata.sp_phase.offset;
          cfg_r[shadow].sp_period <= wdata.sp_phase.period;
        end
        A_PILOT_GAIN: cfg_r[shadow].pilot_gain <= wdata.word[PILOT_GAIN_W-1:0];
        A_PLC: begin
          cfg_r[shadow].plc_start <= wdata.plc.start;
          cfg_r[shadow].plc_width <= wdata.plc.width;
        end
        A_CP_LFSR_POLY: cfg_r[shadow].cp_lfsr.poly <= wdata.word[PILOT_LFSR_W-1:0];
        A_CP_LFSR_SEED: cfg_r[shadow].cp_lfsr.seed <= wdata.word[PILOT_LFSR_W-1:0];
        A_CP_LFSR_LENGTH: cfg_r[shadow].cp_lfsr.length <= wdata.word[PILOT_LFSR_LEN_W-1:0];
        A_SP_LFSR_POLY: cfg_r[shadow].sp_lfsr.poly <= wdata.word[PILOT_LFSR_W-1:0];
        A_SP_LFSR_SEED: cfg_r[shadow].sp_lfsr.seed <= wdata.word[PILOT_LFSR_W-1:0];
        A_SP_LFSR_LENGTH: cfg_r[shadow].sp_lfsr.length <= wdata.word[PILOT_LFSR_LEN_W-1:0];
        A_EST: begin
          cfg_r[shadow].est_half <= wdata.est.half;
          cfg_r[shadow].est_avg_acq <= wdata.est.avg_acq;
          cfg_r[shadow].est_avg_track <= wdata.est.avg_track;
          cfg_r[shadow].est_noise_avg <= wdata.est.noise_avg;
        end
        A_EST_AGE_LIMIT: cfg_r[shadow].est_age_limit <= wdata.word[SYM_W-1:0];
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < CP_MAX; i++) begin
        if (!i_rst_n) begin
          cp_index_r[b][i] <= '0;
          cp_ref_r[b][i]   <= 1'b0;
          cp_excl_r[b][i]  <= 1'b0;
        end else begin
          if (cp_wr && (shadow == 1'(b)) && (tb_cp_entry == CP_ENTRY_W'(i))) begin
            cp_index_r[b][i] <= wdata.cp_entry.index;
          end
          if (expand_ref_wr && (shadow == 1'(b)) && (expand_ref_ptr == CP_PTR_W'(i))) begin
            cp_ref_r[b][i] <= expand_ref_bit;
          end
          if (expand_excl_wr && (expand_bank_r == 1'(b)) && (expand_excl_ptr == CP_PTR_W'(i))) begin
            cp_excl_r[b][i] <= expand_excl_bit;
          end
        end
      end
    end
  end

  // Table bus sequence
  logic tb_excl_grant;
  logic tb_coef_grant;

  assign tb_excl_grant = !init_r && !(stream_word_rd && (stream_word_bank == tb_bank_r)) &&
      !(expand_word_rd && (shadow == tb_bank_r));
  assign tb_coef_grant = !init_r && !(i_coef_rd_en && (i_coef_rd_bank == tb_bank_r));
  assign tb_ram_go = (tb_state_r == TB_RAM) && (tb_coef_r ? tb_coef_grant : tb_excl_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_state_r  <= TB_IDLE;
      rsp_ack_r   <= 1'b0;
      rsp_err_r   <= 1'b0;
      rsp_rdata_r <= '0;
      tb_bank_r   <= 1'b0;
      tb_write_r  <= 1'b0;
      tb_coef_r   <= 1'b0;
      tb_word_r   <= '0;
    end else begin
      rsp_ack_r <= 1'b0;
      unique case (tb_state_r)
        TB_IDLE: begin
          if (tb_accept) begin
            tb_bank_r   <= shadow;
            tb_write_r  <= i_tbus.write;
            tb_coef_r   <= tb_is_coef;
            tb_word_r   <= tb_word[WORD_ADDR_W-1:0];
            tb_wdata_r  <= i_tbus.wdata;
            rsp_rdata_r <= '0;
            rsp_err_r   <= 1'b0;
            if (!(tb_is_scalar || tb_is_cp || tb_is_excl || tb_is_coef)) begin
              rsp_err_r <= 1'b1;
              rsp_ack_r <= 1'b1;
            end else if (i_tbus.write && (shadow_locked || (tb_word == A_TABLE_STATUS))) begin
              rsp_err_r <= 1'b1;
              rsp_ack_r <= 1'b1;
            end else if (tb_is_excl || tb_is_coef) begin
              tb_state_r <= TB_RAM;
            end else begin
              rsp_ack_r <= 1'b1;
              if (!i_tbus.write) begin
                if (tb_is_cp) begin
                  rsp_rdata_r <= cp_rdata;
                end else begin
                  rsp_rdata_r <= scalar_rdata;
                end
              end
            end
          end
        end
        TB_RAM: begin
          if (tb_ram_go) begin
            if (tb_write_r) begin
              tb_state_r <= TB_IDLE;
              rsp_ack_r  <= 1'b1;
            end else begin
              tb_state_r <= TB_RDATA;
            end
          end
        end
        TB_RDATA: begin
          tb_state_r <= TB_RHOLD;
          rsp_rdata_r <= tb_coef_r ? TB_DATA_W'(signed'(coef_rdata[tb_bank_r]))
              : excl_rdata[tb_bank_r];
        end
        TB_RHOLD: begin
          tb_state_r <= TB_IDLE;
          rsp_ack_r  <= 1'b1;
        end
        default: tb_state_r <= TB_IDLE;
      endcase
    end
  end

  assign o_tbus.ack   = rsp_ack_r;
  assign o_tbus.err   = rsp_err_r;
  assign o_tbus.rdata = rsp_rdata_r;

  // RAM ports: sweep, then the datapath, then the expansion, then the table bus
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      excl_en[b] = 1'b0;
      excl_we[b] = 1'b0;
      excl_addr[b] = '0;
      excl_wdata[b] = '0;
      coef_en[b] = 1'b0;
      coef_we[b] = 1'b0;
      coef_addr[b] = '0;
      coef_wdata[b] = '0;

      if (init_r) begin
        excl_en[b]   = 1'b1;
        excl_we[b]   = 1'b1;
        excl_addr[b] = init_addr_r;
        coef_en[b]   = 1'b1;
        coef_we[b]   = 1'b1;
        coef_addr[b] = init_addr_r;
      end else begin
        if (stream_word_rd && (stream_word_bank == 1'(b))) begin
          excl_en[b]   = 1'b1;
          excl_addr[b] = stream_word_addr;
        end else if (expand_word_rd && (shadow == 1'(b))) begin
          excl_en[b]   = 1'b1;
          excl_addr[b] = expand_word_addr;
        end else if (tb_ram_go && !tb_coef_r && (tb_bank_r == 1'(b))) begin
          excl_en[b] = 1'b1;
          excl_we[b] = tb_write_r;
          excl_addr[b] = tb_word_r;
          excl_wdata[b] = tb_wdata_r.word;
        end

        if (i_coef_rd_en && (i_coef_rd_bank == 1'(b))) begin
          coef_en[b]   = 1'b1;
          coef_addr[b] = i_coef_rd_addr;
        end else if (tb_ram_go && tb_coef_r && (tb_bank_r == 1'(b))) begin
          coef_en[b] = 1'b1;
          coef_we[b] = tb_write_r;
          coef_addr[b] = tb_word_r;
          coef_wdata[b] = tb_wdata_r.word[COEF_W-1:0];
        end
      end
    end
  end

  // Pass-1 CP reads
  logic cp_rd1_r;
  logic cp_bank1_r;
  logic [CP_PTR_W-1:0] cp_ptr1_r;
  sc_index_t cp_index2_r;
  logic cp_ref2_r;
  logic cp_excl2_r;
  logic cp_in_range;

  assign cp_in_range = !cp_ptr1_r[CP_PTR_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      cp_rd1_r <= 1'b0;
    end else begin
      cp_rd1_r <= i_cp_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cp_rd_en) begin
      cp_bank1_r <= i_cp_rd_bank;
      cp_ptr1_r  <= i_cp_rd_ptr;
    end
    if (cp_rd1_r) begin
      cp_index2_r <= cp_read(cp_index_r[cp_bank1_r], cp_ptr1_r);
      cp_ref2_r   <= cp_in_range && cp_ref_r[cp_bank1_r][cp_ptr1_r[CP_PTR_W-2:0]];
      cp_excl2_r  <= cp_in_range && cp_excl_r[cp_bank1_r][cp_ptr1_r[CP_PTR_W-2:0]];
    end
    o_cp_rd_index <= cp_index2_r;
    o_cp_rd_ref <= cp_ref2_r;
    o_cp_rd_excluded <= cp_excl2_r;
  end

  // Coefficient reads
  logic coef_bank1_r;

  always_ff @(posedge i_clk) begin
    coef_bank1_r   <= i_coef_rd_bank;
    o_coef_rd_data <= coef_rdata[coef_bank1_r];
  end

  // Only the symbol number and bank of the tag are read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_sym_tag, i_tbus.addr[BYTE_SEL_W-1:0]};

`ifndef SYNTHESIS
  // In-flight counts and commit
  a_count_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_chan_rst_n)
      i_sym_done |-> (inflight_r[i_sym_done_bank] != '0)
      || (i_sym_start && (i_sym_tag.cfg_bank == i_sym_done_bank)));

  a_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_chan_rst_n)
      i_sym_start |-> inflight_r[i_sym_tag.cfg_bank] != '1);

  a_tag_from_next_bank :
  assert property (@(posedge i_clk) disable iff (!i_chan_rst_n)
      i_sym_start && (i_sym_tag.cfg_bank == shadow) |-> pending_r || cancel_late_r);

  a_late_cancel_ends_commit :
  assert property (@(posedge i_clk) disable iff (!i_chan_rst_n) cancel_late_r |-> !pending_r);

  // Table bus and RAM ports
  a_shadow_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tb_ram_go && tb_write_r |-> tb_bank_r == shadow);

  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_ack_r |=> !rsp_ack_r);

  a_no_datapath_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_r |-> !i_coef_rd_en && !stream_word_rd);

  // Table writes per bank, the sweep after global reset aside
  logic [1:0] check_write;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      check_write[b] = !init_r && (
          ((scalar_wr || cp_wr || expand_ref_wr) && (shadow == 1'(b)))
          || (expand_excl_wr && (expand_bank_r == 1'(b)))
          || excl_we[b] || coef_we[b]);
    end
  end

  a_active_never_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_write[active_r]);

  for (genvar b = 0; b < 2; b++) begin : g_check_bank
    a_written_bank_drained :
    assert property (@(posedge i_clk) disable iff (!i_chan_rst_n)
        check_write[b] |-> inflight_r[b] == '0 && o_next_bank != 1'(b)
        && !(i_sym_start && (i_sym_tag.cfg_bank == 1'(b))));
  end
`endif

endmodule
