// Register block, one channel's map and its channel control, for the control unit test
module jdb_control_tb
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst_n,
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    input logic [17:0] i_axil_awaddr,
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [31:0] i_axil_wdata,
    input logic [3:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    input logic [17:0] i_axil_araddr,
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,
    output logic o_irq,
    input logic i_acq_found,
    input logic i_lock,
    input logic i_loss,
    output logic o_rst_n,
    output logic o_sample_ready,
    input logic i_datapath_read,
    output logic [2:0] o_state,
    output logic [3:0] o_epoch,
    output logic o_sweep,
    output logic o_next_bank,
    input logic [15:0] i_next_symbol,
    input logic i_sym_start,
    input logic [15:0] i_sym_number,
    input logic i_sym_bank,
    input logic i_sym_done,
    input logic i_sym_done_bank,
    input logic i_p2_start,
    input logic [15:0] i_p2_symbol,
    input logic i_p2_bank,
    input logic i_p2_valid,
    input logic [12:0] i_p2_index,
    input logic i_p2_done,
    input logic i_sp_phase_valid,
    input logic [8:0] i_sp_phase,
    input logic i_restart_valid,
    input logic [15:0] i_restart_symbol,
    output logic [5:0] o_p2_info,
    input logic i_cp_rd_en,
    input logic i_cp_rd_bank,
    input logic [7:0] i_cp_rd_ptr,
    output logic [14:0] o_cp_rd,
    input logic i_coef_rd_en,
    input logic i_coef_rd_bank,
    input logic [7:0] i_coef_rd_addr,
    output logic [17:0] o_coef_rd_data,
    input logic i_mer_ready,
    input logic [15:0] i_mer
);

  tbus_req_t [0:0] tbus_req;
  tbus_rsp_t [0:0] tbus_rsp;
  commit_req_t [0:0] commit;
  live_cfg_t [0:0] live;
  logic [0:0] reg_chan_rst;
  chan_status_t [0:0] status;
  chan_events_t [0:0] events;
  bank_cfg_t [1:0] bank_cfg;
  commit_status_t commit_status;
  logic late;
  logic mode_change;
  logic lock_event;
  logic loss_event;
  chan_state_e state;
  frame_tag_t sym_tag;
  frame_tag_t p2_tag;
  p2_beat_t p2_issue;
  sc_info_t p2_info;
  sc_index_t cp_index;
  logic cp_ref;
  logic cp_excluded;

  always_comb begin
    sym_tag = '0;
    sym_tag.symbol = i_sym_number;
    sym_tag.cfg_bank = i_sym_bank;
    sym_tag.epoch = o_epoch;
    p2_tag = '0;
    p2_tag.symbol = i_p2_symbol;
    p2_tag.cfg_bank = i_p2_bank;
    p2_tag.epoch = o_epoch;
    p2_issue = '0;
    p2_issue.valid = i_p2_valid;
    p2_issue.first = i_p2_valid && (i_p2_index == '0);
    p2_issue.index = i_p2_index;
  end

  jdb_regs #(
      .NUM_CHANNELS(1)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_tbus        (tbus_req),
      .i_tbus        (tbus_rsp),
      .o_commit      (commit),
      .o_live        (live),
      .o_chan_rst    (reg_chan_rst),
      .i_status      (status),
      .i_events      (events),
      .o_irq         (o_irq)
  );

  jdb_chan_ctrl u_chan_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_rst_n    (i_chan_rst_n),
      .i_reg_chan_rst  (reg_chan_rst[0]),
      .i_enable        (live[0].enable),
      .i_bank_cfg      (bank_cfg),
      .i_acq_found     (i_acq_found),
      .i_acq_mismatch  (1'b0),
      .i_lock          (i_lock),
      .i_sp_phase_valid(i_sp_phase_valid),
      .i_restart_valid (i_restart_valid),
      .i_restart_symbol(i_restart_symbol),
      .i_loss          (i_loss),
      .i_mode_change   (mode_change),
      .i_p2_done       (i_p2_done),
      .i_p2_tag        (p2_tag),
      .i_pass_busy     (1'b0),
      .i_sweep_busy    (1'b0),
      .o_rst_n         (o_rst_n),
      .o_sample_ready  (o_sample_ready),
      .o_state         (state),
      .o_epoch         (o_epoch),
      .o_sweep         (o_sweep),
      .o_lock_event    (lock_event),
      .o_loss_event    (loss_event)
  );

  // A pass-2 reader of the datapath: a flop on the channel reset that holds the
  // coefficient read enable while the bench asks for reads
  logic datapath_read_r;

  always_ff @(posedge i_clk) begin
    if (!o_rst_n) begin
      datapath_read_r <= 1'b0;
    end else begin
      datapath_read_r <= i_datapath_read;
    end
  end

  jdb_map u_map (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_rst_n    (o_rst_n),
      .i_state         (state),
      .i_tbus          (tbus_req[0]),
      .o_tbus          (tbus_rsp[0]),
      .i_commit        (commit[0]),
      .o_commit_status (commit_status),
      .o_late          (late),
      .o_mode_change   (mode_change),
      .o_bank_cfg      (bank_cfg),
      .o_next_bank     (o_next_bank),
      .i_next_symbol   (i_next_symbol),
      .i_sym_start     (i_sym_start),
      .i_sym_tag       (sym_tag),
      .i_sym_done      (i_sym_done),
      .i_sym_done_bank (i_sym_done_bank),
      .i_cp_rd_en      (i_cp_rd_en),
      .i_cp_rd_bank    (i_cp_rd_bank),
      .i_cp_rd_ptr     (i_cp_rd_ptr),
      .o_cp_rd_index   (cp_index),
      .o_cp_rd_ref     (cp_ref),
      .o_cp_rd_excluded(cp_excluded),
      .i_coef_rd_en    (i_coef_rd_en || datapath_read_r),
      .i_coef_rd_bank  (i_coef_rd_bank),
      .i_coef_rd_addr  (i_coef_rd_addr),
      .o_coef_rd_data  (o_coef_rd_data),
      .i_p2_start      (i_p2_start),
      .i_p2_tag        (p2_tag),
      .i_p2_issue      (p2_issue),
      .o_p2_info       (p2_info),
      .i_sp_phase_valid(i_sp_phase_valid),
      .i_sp_phase      (i_sp_phase)
  );

  always_comb begin
    status[0] = '0;
    status[0].state = state;
    status[0].epoch = o_epoch;
    status[0].commit = commit_status;
    status[0].mer = i_mer;
    events[0] = '0;
    events[0].lock = lock_event;
    events[0].loss_of_lock = loss_event;
    events[0].late_commit = late;
    events[0].mer_ready = i_mer_ready;
  end

  assign o_state = state;
  assign o_p2_info = {
    p2_info.excluded, p2_info.is_cp, p2_info.is_plc, p2_info.is_sp, p2_info.cp_ref, p2_info.sp_ref
  };
  assign o_cp_rd = {cp_excluded, cp_ref, cp_index};

endmodule
