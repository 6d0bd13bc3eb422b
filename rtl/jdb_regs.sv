// AXI4-Lite slave for the global page and one page per channel. Address and data are
// captured in either order, and one write and one read are executed at a time, the write
// first when both are ready. Channel registers sit in jdb_regs_chan, and accesses to
// 0x0400-0x3FFF of a channel page go to that channel's map over the table bus.
module jdb_regs
  import jdb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2,
    parameter int ADDR_W = 18
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    input logic [ADDR_W-1:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [REG_WORD_W-1:0] i_axil_wdata,
    input logic [3:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    input logic [ADDR_W-1:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [REG_WORD_W-1:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,
    output tbus_req_t [NUM_CHANNELS-1:0] o_tbus,
    input tbus_rsp_t [NUM_CHANNELS-1:0] i_tbus,
    output commit_req_t [NUM_CHANNELS-1:0] o_commit,
    output live_cfg_t [NUM_CHANNELS-1:0] o_live,
    output logic [NUM_CHANNELS-1:0] o_chan_rst,
    input chan_status_t [NUM_CHANNELS-1:0] i_status,
    input chan_events_t [NUM_CHANNELS-1:0] i_events,
    output logic o_irq
);

  localparam int DATA_W = REG_WORD_W;
  localparam int PAGE_W = 2;
  localparam int OFFSET_W = 16;
  localparam int BYTE_SEL_W = 2;
  localparam int CHAN_SEL_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ID reads "JDB1" in ASCII
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4A44_4231;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Global page byte offsets
  localparam logic [OFFSET_W-1:0] G_ID = 16'h0000;
  localparam logic [OFFSET_W-1:0] G_VERSION = 16'h0004;
  localparam logic [OFFSET_W-1:0] G_NUM_CHANNELS = 16'h0008;
  localparam logic [OFFSET_W-1:0] G_SCRATCH = 16'h000C;
  localparam logic [OFFSET_W-1:0] G_IRQ_STATUS = 16'h0010;
  localparam logic [OFFSET_W-1:0] G_IRQ_ENABLE = 16'h0014;

  // Table window inside a channel page, with the channel registers below it
  localparam logic [OFFSET_W-1:0] TABLE_FIRST = 16'h0400;
  localparam logic [OFFSET_W-1:0] TABLE_END = 16'h4000;
  localparam int CHAN_REG_ADDR_W = $clog2(TABLE_FIRST);

  typedef enum logic [1:0] {
    EXEC_IDLE = 2'd0,
    EXEC_TABLE_WRITE = 2'd1,
    EXEC_TABLE_READ = 2'd2
  } exec_state_e;

  // Address, data and response slots
  logic aw_full_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic w_full_r;
  logic [DATA_W-1:0] w_data_r;
  logic [3:0] w_strb_r;
  logic ar_full_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic rvalid_r;
  logic [1:0] rresp_r;
  logic [DATA_W-1:0] rdata_r;
  exec_state_e exec_r;
  logic [CHAN_SEL_W-1:0] exec_chan_r;

  assign o_axil_awready = i_rst_n && !aw_full_r && !bvalid_r;
  assign o_axil_wready  = i_rst_n && !w_full_r && !bvalid_r;
  assign o_axil_arready = i_rst_n && !ar_full_r && !rvalid_r;

  // Execution
  logic do_write;
  logic do_read;
  logic [ADDR_W-1:0] exec_addr;
  logic [PAGE_W-1:0] page;
  logic [OFFSET_W-1:0] offset;
  logic is_global;
  logic is_chan;
  logic [CHAN_SEL_W-1:0] chan;
  logic is_table;
  logic is_local;
  logic strobes_ok;

  assign do_write = (exec_r == EXEC_IDLE) && aw_full_r && w_full_r && !bvalid_r;
  assign do_read = (exec_r == EXEC_IDLE) && ar_full_r && !rvalid_r && !do_write;
  assign exec_addr = do_write ? aw_addr_r : ar_addr_r;
  assign page = exec_addr[ADDR_W-1-:PAGE_W];
  assign offset = {exec_addr[OFFSET_W-1:BYTE_SEL_W], BYTE_SEL_W'(0)};
  assign is_global = (page == '0);
  assign is_chan = (page != '0) && (32'(page) <= NUM_CHANNELS);
  assign chan = CHAN_SEL_W'(page - 1'b1);
  assign is_table = is_chan && (offset >= TABLE_FIRST) && (offset < TABLE_END);
  assign is_local = is_chan && (offset < TABLE_FIRST);
  assign strobes_ok = (w_strb_r == '1);

  // Global page
  logic [DATA_W-1:0] scratch_r;
  logic [NUM_CHANNELS-1:0] irq_enable_r;
  logic [NUM_CHANNELS-1:0] irq_status;
  logic global_wr_ok;
  logic global_rd_ok;
  logic [DATA_W-1:0] global_rdata;

  always_comb begin
    global_wr_ok = 1'b0;
    global_rd_ok = 1'b1;
    global_rdata = '0;
    unique case (offset)
      G_ID: global_rdata = ID_VALUE;
      G_VERSION: global_rdata = VERSION_VALUE;
      G_NUM_CHANNELS: global_rdata = DATA_W'(NUM_CHANNELS);
      G_SCRATCH: begin
        global_rdata = scratch_r;
        global_wr_ok = 1'b1;
      end
      G_IRQ_STATUS: global_rdata[NUM_CHANNELS-1:0] = irq_status;
      G_IRQ_ENABLE: begin
        global_rdata[NUM_CHANNELS-1:0] = irq_enable_r;
        global_wr_ok = 1'b1;
      end
      default: global_rd_ok = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      irq_enable_r <= '0;
    end else if (do_write && strobes_ok && is_global) begin
      if (offset == G_SCRATCH) begin
        scratch_r <= w_data_r;
      end
      if (offset == G_IRQ_ENABLE) begin
        irq_enable_r <= w_data_r[NUM_CHANNELS-1:0];
      end
    end
  end

  // Channel pages
  logic [NUM_CHANNELS-1:0] chan_ok;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0] chan_rdata;
  logic [NUM_CHANNELS-1:0] chan_pending;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    logic selected;
    assign selected = is_local && (chan == CHAN_SEL_W'(ch));

    jdb_regs_chan u_regs_chan (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr         (do_write && strobes_ok && selected),
        .i_rd         (do_read && selected),
        .i_addr       (offset[CHAN_REG_ADDR_W-1:0]),
        .i_wdata      (w_data_r),
        .o_ok         (chan_ok[ch]),
        .o_rdata      (chan_rdata[ch]),
        .o_live       (o_live[ch]),
        .o_commit     (o_commit[ch]),
        .o_chan_rst   (o_chan_rst[ch]),
        .i_status     (i_status[ch]),
        .i_events     (i_events[ch]),
        .o_int_pending(chan_pending[ch])
    );
  end

  // Local access result
  logic local_ok;
  logic [DATA_W-1:0] local_rdata;

  always_comb begin
    local_ok = 1'b0;
    local_rdata = '0;
    if (is_global) begin
      local_ok = do_write ? global_wr_ok : global_rd_ok;
      local_rdata = global_rdata;
    end else if (is_local) begin
      local_ok = |chan_ok;
      local_rdata = chan_rdata[chan];
    end
  end

  // Table bus, one request at a time per channel
  tbus_req_t [NUM_CHANNELS-1:0] tbus_r;
  logic table_ack;
  logic table_err;
  logic [DATA_W-1:0] table_rdata;

  assign table_ack   = i_tbus[exec_chan_r].ack;
  assign table_err   = i_tbus[exec_chan_r].err;
  assign table_rdata = i_tbus[exec_chan_r].rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_r <= EXEC_IDLE;
      exec_chan_r <= '0;
      tbus_r <= '0;
    end else begin
      unique case (exec_r)
        EXEC_IDLE: begin
          if ((do_write && strobes_ok && is_table) || (do_read && is_table)) begin
            exec_r <= do_write ? EXEC_TABLE_WRITE : EXEC_TABLE_READ;
            exec_chan_r <= chan;
            tbus_r[chan].valid <= 1'b1;
            tbus_r[chan].write <= do_write;
            tbus_r[chan].addr <= offset;
            tbus_r[chan].wdata <= w_data_r;
          end
        end
        EXEC_TABLE_WRITE, EXEC_TABLE_READ: begin
          if (table_ack) begin
            exec_r <= EXEC_IDLE;
            tbus_r[exec_chan_r].valid <= 1'b0;
          end
        end
        default: exec_r <= EXEC_IDLE;
      endcase
    end
  end

  assign o_tbus = tbus_r;

  // Address and data capture
  logic write_done;
  logic read_done;

  assign write_done = (do_write && !(strobes_ok && is_table)) ||
      ((exec_r == EXEC_TABLE_WRITE) && table_ack);
  assign read_done = (do_read && !is_table) || ((exec_r == EXEC_TABLE_READ) && table_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_full_r <= 1'b1;
      end else if (write_done) begin
        aw_full_r <= 1'b0;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_full_r <= 1'b1;
      end else if (write_done) begin
        w_full_r <= 1'b0;
      end
      if (i_axil_arvalid && o_axil_arready) begin
        ar_full_r <= 1'b1;
      end else if (read_done) begin
        ar_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (i_axil_wvalid && o_axil_wready) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (i_axil_arvalid && o_axil_arready) begin
      ar_addr_r <= i_axil_araddr;
    end
  end

  // Responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rresp_r  <= RESP_OKAY;
      rdata_r  <= '0;
    end else begin
      if (write_done) begin
        bvalid_r <= 1'b1;
        if (exec_r == EXEC_TABLE_WRITE) begin
          bresp_r <= table_err ? RESP_SLVERR : RESP_OKAY;
        end else begin
          bresp_r <= (strobes_ok && local_ok) ? RESP_OKAY : RESP_SLVERR;
        end
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end

      if (read_done) begin
        rvalid_r <= 1'b1;
        if (exec_r == EXEC_TABLE_READ) begin
          rresp_r <= table_err ? RESP_SLVERR : RESP_OKAY;
          rdata_r <= table_err ? '0 : table_rdata;
        end else begin
          rresp_r <= local_ok ? RESP_OKAY : RESP_SLVERR;
          rdata_r <= local_ok ? local_rdata : '0;
        end
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rresp  = rresp_r;
  assign o_axil_rdata  = rdata_r;

  // Interrupt
  logic irq_r;

  assign irq_status = chan_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Protection bits and byte lanes carry no meaning here
  logic unused_ok;
  assign unused_ok = &{1'b0, i_axil_awprot, i_axil_arprot, exec_addr[BYTE_SEL_W-1:0]};

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp));

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable({o_axil_rdata, o_axil_rresp}));

  // Table bus: one request at a time, held until its ack, raised only while executing
  logic [NUM_CHANNELS-1:0] tbus_valid;
  tbus_req_t tbus_sel;

  assign tbus_sel = tbus_r[exec_chan_r];

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_tbus_valid
    assign tbus_valid[ch] = tbus_r[ch].valid;

    a_ack_for_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tbus[ch].ack |-> $past(tbus_valid[ch]));
  end

  a_one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tbus_valid));

  a_tbus_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tbus_sel.valid && !table_ack |=> tbus_sel.valid && $stable(tbus_sel));

  a_request_while_executing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (exec_r != EXEC_IDLE) == (|tbus_valid));

  a_exec_channel_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exec_r != EXEC_IDLE |-> 32'(exec_chan_r) < NUM_CHANNELS);

  // AW and W beats taken and not yet answered
  logic [1:0] aw_owed_r;
  logic [1:0] w_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_owed_r <= '0;
      w_owed_r  <= '0;
    end else begin
      aw_owed_r <= aw_owed_r + 2'(i_axil_awvalid && o_axil_awready)
          - 2'(o_axil_bvalid && i_axil_bready);
      w_owed_r <= w_owed_r + 2'(i_axil_wvalid && o_axil_wready)
          - 2'(o_axil_bvalid && i_axil_bready);
    end
  end

  a_one_write_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_owed_r <= 2'd1 && w_owed_r <= 2'd1);

  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid |-> aw_owed_r == 2'd1 && w_owed_r == 2'd1);
`endif

endmodule
