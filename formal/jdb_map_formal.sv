// Formal harness for jdb_map: in-flight counts, commit and the table banks a symbol holds
module jdb_map_formal
  import jdb_pkg::*;
#(
    parameter bit CANCEL_AT_OPEN = 1'b0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_chan_rst_n,
    input chan_state_e         i_state,
    input tbus_req_t           i_tbus,
    input commit_req_t         i_commit,
    input sym_num_t            i_next_symbol,
    input logic                i_open,
    input frame_tag_t          i_open_tag,
    input logic                i_sym_done,
    input logic                i_sym_done_bank,
    input logic                i_cp_rd_en,
    input logic                i_cp_rd_bank,
    input logic [CP_PTR_W-1:0] i_cp_rd_ptr,
    input logic                i_coef_rd_en,
    input logic                i_coef_rd_bank,
    input logic [7:0]          i_coef_rd_addr,
    input logic                i_p2_start,
    input frame_tag_t          i_p2_tag,
    input p2_beat_t            i_p2_issue,
    input logic                i_sp_phase_valid,
    input logic [8:0]          i_sp_phase
);

  localparam int REF_W = 5;
  localparam int HELD_MAX = 8;

  tbus_rsp_t tbus_rsp;
  commit_status_t commit_status;
  logic late;
  logic mode_change;
  bank_cfg_t [1:0] bank_cfg;
  logic next_bank;
  sc_index_t cp_rd_index;
  logic cp_rd_ref;
  logic cp_rd_excluded;
  logic signed [17:0] coef_rd_data;
  sc_info_t p2_info;

  // Window model
  // A window samples o_next_bank when it opens and starts its symbol a cycle later, as the
  // window does.
  logic sym_start_r;
  frame_tag_t sym_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      sym_start_r <= 1'b0;
    end else begin
      sym_start_r <= i_open;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_open) begin
      sym_tag_r <= i_open_tag;
      sym_tag_r.cfg_bank <= next_bank;
    end
  end

  jdb_map u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_rst_n    (i_chan_rst_n),
      .i_state         (i_state),
      .i_tbus          (i_tbus),
      .o_tbus          (tbus_rsp),
      .i_commit        (i_commit),
      .o_commit_status (commit_status),
      .o_late          (late),
      .o_mode_change   (mode_change),
      .o_bank_cfg      (bank_cfg),
      .o_next_bank     (next_bank),
      .i_next_symbol   (i_next_symbol),
      .i_sym_start     (sym_start_r),
      .i_sym_tag       (sym_tag_r),
      .i_sym_done      (i_sym_done),
      .i_sym_done_bank (i_sym_done_bank),
      .i_cp_rd_en      (i_cp_rd_en),
      .i_cp_rd_bank    (i_cp_rd_bank),
      .i_cp_rd_ptr     (i_cp_rd_ptr),
      .o_cp_rd_index   (cp_rd_index),
      .o_cp_rd_ref     (cp_rd_ref),
      .o_cp_rd_excluded(cp_rd_excluded),
      .i_coef_rd_en    (i_coef_rd_en),
      .i_coef_rd_bank  (i_coef_rd_bank),
      .i_coef_rd_addr  (i_coef_rd_addr),
      .o_coef_rd_data  (coef_rd_data),
      .i_p2_start      (i_p2_start),
      .i_p2_tag        (i_p2_tag),
      .i_p2_issue      (i_p2_issue),
      .o_p2_info       (p2_info),
      .i_sp_phase_valid(i_sp_phase_valid),
      .i_sp_phase      (i_sp_phase)
  );

  // Start in reset, and the global reset holds the channel in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_chan_rst_n);
  end

  // Register block
  // A table request is held until its ack and dropped after it, and a commit or cancel
  // comes from a register write, which never overlaps a table request.
  logic tbus_valid_r;
  logic tbus_ack_r;
  tbus_req_t tbus_r;

  always_ff @(posedge i_clk) begin
    tbus_valid_r <= i_rst_n && i_tbus.valid;
    tbus_ack_r <= tbus_rsp.ack;
    tbus_r <= i_tbus;
  end

  always_comb begin
    if (i_rst_n) begin
      if (tbus_valid_r && !tbus_ack_r) assume (i_tbus == tbus_r);
      if (tbus_ack_r) assume (!i_tbus.valid);
      assume (!(i_commit.commit || i_commit.cancel) || !i_tbus.valid);
      assume (!(i_commit.commit && i_commit.cancel));
    end
  end

  // A cancel in the cycle a window opens races the commit for that symbol. The prove task
  // rules it out and the cancel task keeps it.
  always_comb begin
    if (!CANCEL_AT_OPEN) begin
      assume (!(i_open && i_commit.cancel));
    end
  end

  // Symbols started and not yet done, per bank
  logic [1:0][REF_W-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_chan_rst_n) begin
      live_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        live_r[b] <= live_r[b] + REF_W'(sym_start_r && (sym_tag_r.cfg_bank == 1'(b)))
            - REF_W'(i_sym_done && (i_sym_done_bank == 1'(b)));
      end
    end
  end

  // Banks held by a symbol, from the window opening to its done
  logic [1:0][REF_W-1:0] held;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      held[b] = live_r[b] + REF_W'(sym_start_r && (sym_tag_r.cfg_bank == 1'(b)))
          + REF_W'(i_open && (next_bank == 1'(b)));
    end
  end

  // Windows open outside search, after the table sweep and never in consecutive cycles
  // (they are a symbol apart), a done belongs to a started symbol, and only a few symbols
  // are in flight
  always_comb begin
    if (i_chan_rst_n) begin
      assume (!i_open || (i_state != CH_SEARCH && !u_dut.init_r && !sym_start_r));
      assume (!i_sym_done || live_r[i_sym_done_bank] != '0);
      assume (32'(held[0]) + 32'(held[1]) <= HELD_MAX);
    end else begin
      assume (!i_open && !i_sym_done);
    end
  end

  // Table writes per bank, the sweep after global reset aside
  logic [1:0] table_write;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      table_write[b] = !u_dut.init_r && (
          ((u_dut.scalar_wr || u_dut.cp_wr || u_dut.expand_ref_wr) && (u_dut.shadow == 1'(b)))
          || (u_dut.expand_excl_wr && (u_dut.expand_bank_r == 1'(b)))
          || u_dut.excl_we[b] || u_dut.coef_we[b]);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && i_chan_rst_n) begin
      assert (u_dut.inflight_r[0] == live_r[0]);
      assert (u_dut.inflight_r[1] == live_r[1]);
      assert (!sym_start_r || sym_tag_r.cfg_bank == u_dut.active_r || u_dut.apply);
      assert (!table_write[0] || held[0] == '0);
      assert (!table_write[1] || held[1] == '0);
      assert (!table_write[u_dut.active_r]);
      assert (!table_write[next_bank]);
    end
  end

endmodule
