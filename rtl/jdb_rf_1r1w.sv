// Register file wrapper with one write port and a registered read port that holds while idle
module jdb_rf_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    input  logic              i_drop,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACRO_SIZE = WIDTH * DEPTH > FLOP_MAX_BITS;

`ifdef JDB_ASAP7_MACROS
  localparam bit USE_MACRO = MACRO_SIZE;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end

  end else begin : g_macro
    // With JDB_ASAP7_MACROS defined, arrays over 4,096 bits are tiled onto the fakeregfile
    // macros. Up to 64 words use the 64x64 macro, deeper arrays the 128x64.
    localparam bit DEEP = DEPTH > 64;
    localparam int MACRO_DEPTH = DEEP ? 128 : 64;
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int ROW_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] wword;
    logic [MACRO_ADDR_W-1:0] rword;
    logic [BANK_W-1:0] wbank;
    logic [BANK_W-1:0] rbank;
    logic [ROW_W-1:0] wdata_row;
    logic [BANK_W-1:0] rbank_r;
    logic read_r;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] hold_r;

    // Column padding above WIDTH is written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROW_W-1:0] bank_rdata[BANKS];
    logic [ADDR_W+MACRO_ADDR_W-1:0] waddr_ext;
    logic [ADDR_W+MACRO_ADDR_W-1:0] raddr_ext;
    /* verilator lint_on UNUSEDSIGNAL */

    assign waddr_ext = (ADDR_W + MACRO_ADDR_W)'(i_waddr);
    assign raddr_ext = (ADDR_W + MACRO_ADDR_W)'(i_raddr);
    assign wword = waddr_ext[MACRO_ADDR_W-1:0];
    assign rword = raddr_ext[MACRO_ADDR_W-1:0];
    assign wbank = (BANKS > 1) ? BANK_W'(waddr_ext >> MACRO_ADDR_W) : '0;
    assign rbank = (BANKS > 1) ? BANK_W'(raddr_ext >> MACRO_ADDR_W) : '0;
    assign wdata_row = ROW_W'(i_wdata);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (DEEP) begin : g_128x64
          fakeregfile_128x64 u_rf (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (i_we && wbank == BANK_W'(b)),
              .ren_in   (i_re && rbank == BANK_W'(b)),
              .waddr_in (wword),
              .raddr_in (rword),
              .wdata_in (wdata_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_rf (
              .wclk     (i_clk),
              .rclk     (i_clk),
              .wen_in   (i_we && wbank == BANK_W'(b)),
              .ren_in   (i_re && rbank == BANK_W'(b)),
              .waddr_in (wword),
              .raddr_in (rword),
              .wdata_in (wdata_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Hold the last read, whatever the macro output does between reads
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        rbank_r <= rbank;
      end
      if (read_r) begin
        hold_r <= rdata;
      end
    end

    assign rdata   = bank_rdata[rbank_r][WIDTH-1:0];
    assign o_rdata = read_r ? rdata : hold_r;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH);

  a_drop_with_read :
  assert property (@(posedge i_clk) i_drop |-> i_re);

  // The macro leaves a read of the word being written undefined, where the flops return the
  // old word. We check every array of macro size, in flops too, so that a collision shows in
  // any run. The instance asserts i_drop on a read whose data it replaces by a bypass.
  if (MACRO_SIZE) begin : g_macro_checks
    a_no_collision :
    assert property (@(posedge i_clk) !(i_we && i_re && !i_drop && i_waddr == i_raddr));
  end
`endif

endmodule
