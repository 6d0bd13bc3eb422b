// Placeholder with the final ports, replaced by the unit's logic
module jdb_regs
  import jdb_pkg::*;
#(
  parameter int NUM_CHANNELS = 2,
  parameter int ADDR_W = 18
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_axil_awvalid,
  output logic o_axil_awready,
  input  logic [ADDR_W-1:0] i_axil_awaddr,
  input  logic [2:0] i_axil_awprot,
  input  logic i_axil_wvalid,
  output logic o_axil_wready,
  input  logic [31:0] i_axil_wdata,
  input  logic [3:0] i_axil_wstrb,
  output logic o_axil_bvalid,
  input  logic i_axil_bready,
  output logic [1:0] o_axil_bresp,
  input  logic i_axil_arvalid,
  output logic o_axil_arready,
  input  logic [ADDR_W-1:0] i_axil_araddr,
  input  logic [2:0] i_axil_arprot,
  output logic o_axil_rvalid,
  input  logic i_axil_rready,
  output logic [31:0] o_axil_rdata,
  output logic [1:0] o_axil_rresp,
  output tbus_req_t [NUM_CHANNELS-1:0] o_tbus,
  input  tbus_rsp_t [NUM_CHANNELS-1:0] i_tbus,
  output commit_req_t [NUM_CHANNELS-1:0] o_commit,
  output live_cfg_t [NUM_CHANNELS-1:0] o_live,
  output logic [NUM_CHANNELS-1:0] o_chan_rst,
  input  chan_status_t [NUM_CHANNELS-1:0] i_status,
  input  chan_events_t [NUM_CHANNELS-1:0] i_events,
  output logic o_irq
);

  assign o_axil_awready = '0;
  assign o_axil_wready = '0;
  assign o_axil_bvalid = '0;
  assign o_axil_bresp = '0;
  assign o_axil_arready = '0;
  assign o_axil_rvalid = '0;
  assign o_axil_rdata = '0;
  assign o_axil_rresp = '0;
  assign o_tbus = '0;
  assign o_commit = '0;
  assign o_live = '0;
  assign o_chan_rst = '0;
  assign o_irq = '0;

endmodule
