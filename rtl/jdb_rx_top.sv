// Receiver top: NUM_CHANNELS channels around one shared FFT and one register block.
// The large build has two channels, the small build one, with the same features.
module jdb_rx_top
  import jdb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int AXIL_ADDR_W  = 18
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_chan_rst_n,

    // Samples, one channel per element
    input  logic  [NUM_CHANNELS-1:0] i_sample_valid,
    input  iq16_t [NUM_CHANNELS-1:0] i_sample,
    output logic  [NUM_CHANNELS-1:0] o_sample_ready,

    // AXI4-Stream masters
    output logic [NUM_CHANNELS-1:0]       o_axis_tvalid,
    input  logic [NUM_CHANNELS-1:0]       i_axis_tready,
    output logic [NUM_CHANNELS-1:0][63:0] o_axis_tdata,
    output logic [NUM_CHANNELS-1:0]       o_axis_tlast,
    output logic [NUM_CHANNELS-1:0][15:0] o_axis_tuser,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [ REG_WORD_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [ REG_WORD_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    output logic o_irq
);

  // Scheduler and channel links
  logic         [NUM_CHANNELS-1:0] frame_ready;
  frame_tag_t   [NUM_CHANNELS-1:0] head_tag;
  logic         [NUM_CHANNELS-1:0] rd_start;
  logic         [NUM_CHANNELS-1:0] rd_valid;
  iq16_t        [NUM_CHANNELS-1:0] rd_sample;
  logic         [NUM_CHANNELS-1:0] rd_cut;
  logic         [NUM_CHANNELS-1:0] bank_avail;
  logic         [NUM_CHANNELS-1:0] chan_active;
  logic         [NUM_CHANNELS-1:0] chan_discard;

  // FFT input and output
  logic         [       IDX_W-2:0] fft_in_count;
  logic                            fft_in_valid;
  logic                            fft_in_first;
  iq16_t                           fft_in_sample;
  frame_tag_t                      fft_in_tag;
  logic                            fft_in_cut;
  logic                            fft_valid;
  logic                            fft_first;
  logic                            fft_last;
  sc_index_t                       fft_bin_num;
  iq18_t                           fft_bin;
  frame_tag_t                      fft_tag;
  logic                            fft_discard;
  logic                            fft_sat;

  // Register links
  tbus_req_t    [NUM_CHANNELS-1:0] tbus_req;
  tbus_rsp_t    [NUM_CHANNELS-1:0] tbus_rsp;
  commit_req_t  [NUM_CHANNELS-1:0] commit;
  live_cfg_t    [NUM_CHANNELS-1:0] live;
  logic         [NUM_CHANNELS-1:0] reg_chan_rst;
  chan_status_t [NUM_CHANNELS-1:0] status;
  chan_events_t [NUM_CHANNELS-1:0] events;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    jdb_channel #(
        .CHANNEL(ch)
    ) u_channel (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_chan_rst_n  (i_chan_rst_n[ch]),
        .i_sample_valid(i_sample_valid[ch]),
        .i_sample      (i_sample[ch]),
        .o_sample_ready(o_sample_ready[ch]),
        .o_axis_tvalid (o_axis_tvalid[ch]),
        .i_axis_tready (i_axis_tready[ch]),
        .o_axis_tdata  (o_axis_tdata[ch]),
        .o_axis_tlast  (o_axis_tlast[ch]),
        .o_axis_tuser  (o_axis_tuser[ch]),
        .o_frame_ready (frame_ready[ch]),
        .o_head_tag    (head_tag[ch]),
        .i_rd_start    (rd_start[ch]),
        .o_rd_valid    (rd_valid[ch]),
        .o_rd_sample   (rd_sample[ch]),
        .o_rd_cut      (rd_cut[ch]),
        .o_bank_avail  (bank_avail[ch]),
        .o_active      (chan_active[ch]),
        .o_discard     (chan_discard[ch]),
        .i_fft_valid   (fft_valid),
        .i_fft_first   (fft_first),
        .i_fft_last    (fft_last),
        .i_fft_bin_num (fft_bin_num),
        .i_fft_bin     (fft_bin),
        .i_fft_tag     (fft_tag),
        .i_fft_discard (fft_discard),
        .i_fft_sat     (fft_sat),
        .i_tbus        (tbus_req[ch]),
        .o_tbus        (tbus_rsp[ch]),
        .i_commit      (commit[ch]),
        .i_live        (live[ch]),
        .i_reg_chan_rst(reg_chan_rst[ch]),
        .o_status      (status[ch]),
        .o_events      (events[ch])
    );
  end

  jdb_fft_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fft_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chan_active (chan_active),
      .i_frame_ready (frame_ready),
      .i_head_tag    (head_tag),
      .o_rd_start    (rd_start),
      .i_rd_valid    (rd_valid),
      .i_rd_sample   (rd_sample),
      .i_rd_cut      (rd_cut),
      .i_bank_avail  (bank_avail),
      .i_fft_in_count(fft_in_count),
      .o_fft_valid   (fft_in_valid),
      .o_fft_first   (fft_in_first),
      .o_fft_sample  (fft_in_sample),
      .o_fft_tag     (fft_in_tag),
      .o_fft_cut     (fft_in_cut)
  );

  jdb_fft #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fft (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_in_count(fft_in_count),
      .i_valid   (fft_in_valid),
      .i_first   (fft_in_first),
      .i_sample  (fft_in_sample),
      .i_tag     (fft_in_tag),
      .i_cut     (fft_in_cut),
      .i_discard (chan_discard),
      .o_valid   (fft_valid),
      .o_first   (fft_first),
      .o_last    (fft_last),
      .o_bin_num (fft_bin_num),
      .o_bin     (fft_bin),
      .o_tag     (fft_tag),
      .o_discard (fft_discard),
      .o_sat     (fft_sat)
  );

  jdb_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ADDR_W      (AXIL_ADDR_W)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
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
      .i_axil_arprot (i_axil_arprot),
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

`ifndef SYNTHESIS
  // Frames on the shared FFT belong to a channel of this build
  a_fft_in_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fft_in_first |-> 32'(fft_in_tag.channel) < NUM_CHANNELS);

  a_fft_out_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fft_first && !fft_discard |-> 32'(fft_tag.channel) < NUM_CHANNELS);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({o_axis_tvalid, o_sample_ready, o_axil_bvalid, o_axil_rvalid, o_irq}));
`endif

endmodule
