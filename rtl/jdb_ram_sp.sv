// Single-port RAM wrapper with a registered read port that a write leaves unchanged
module jdb_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef JDB_ASAP7_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_macro
    // With JDB_ASAP7_MACROS defined, arrays over 4,096 bits are tiled onto the fakeram
    // macros in depth and width. Deep arrays use the 2048x39 macro, shallow ones the 256x32.
    localparam bit DEEP = DEPTH > 256;
    localparam int MACRO_DEPTH = DEEP ? 2048 : 256;
    localparam int MACRO_WIDTH = DEEP ? 39 : 32;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int ROW_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] word;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] wdata_row;
    logic [BANK_W-1:0] bank_r;
    logic read_r;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] hold_r;

    // Column padding above WIDTH is written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROW_W-1:0] bank_rdata[BANKS];
    logic [ADDR_W+MACRO_ADDR_W-1:0] addr_ext;
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr_ext = (ADDR_W + MACRO_ADDR_W)'(i_addr);
    assign word = addr_ext[MACRO_ADDR_W-1:0];
    assign bank = (BANKS > 1) ? BANK_W'(addr_ext >> MACRO_ADDR_W) : '0;
    assign wdata_row = ROW_W'(i_wdata);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (DEEP) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk    (i_clk),
              .ce_in  (i_en && bank == BANK_W'(b)),
              .we_in  (i_we),
              .addr_in(word),
              .wd_in  (wdata_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk    (i_clk),
              .ce_in  (i_en && bank == BANK_W'(b)),
              .we_in  (i_we),
              .addr_in(word),
              .wd_in  (wdata_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // The macro output changes on writes and idle cycles, so the last read is held
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        bank_r <= bank;
      end
      if (read_r) begin
        hold_r <= rdata;
      end
    end

    assign rdata   = bank_rdata[bank_r][WIDTH-1:0];
    assign o_rdata = read_r ? rdata : hold_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule
