// Fixed delay line of the FFT, in flops when short and in single-port RAM when long
module jdb_fft_delay #(
    parameter int WIDTH = 39,
    parameter int DELAY = 64,
    parameter int FLOP_BITS_MAX = 4096
) (
    input  logic             i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // The flop variant has no control state to reset
    input  logic             i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  localparam bit USE_RAM = (WIDTH * DELAY > FLOP_BITS_MAX);

  if (!USE_RAM) begin : g_flops

    // The line is one packed vector shifted as a whole. An unpacked array shifted in a loop
    // elaborates as a memory with a read and a write port per word.
    logic [DELAY-1:0][WIDTH-1:0] line_r;

    if (DELAY == 1) begin : g_single
      always_ff @(posedge i_clk) begin
        line_r <= i_data;
      end
    end else begin : g_shift
      always_ff @(posedge i_clk) begin
        line_r <= {line_r[DELAY-2:0], i_data};
      end
    end

    assign o_data = line_r[DELAY-1];

  end else begin : g_ram

    // Single-port RAM cannot read and write in one cycle, so we pack two samples per word
    // and alternate a write cycle with a read cycle. The RAM path costs three cycles of its
    // own plus an even number of cycles in RAM, and a leading flop makes up an odd remainder.
    localparam int RAM_PATH = 3;
    localparam int LEAD = (DELAY - RAM_PATH) % 2;
    localparam int WORD_LAG = (DELAY - RAM_PATH - LEAD) / 2;
    localparam int DEPTH = 2 ** $clog2(WORD_LAG);
    localparam int ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] ram_in;
    logic [WIDTH-1:0] in_r;
    logic [WIDTH-1:0] hold_r;
    logic [WIDTH-1:0] out_r;
    logic write_r;
    logic [ADDR_W-1:0] wr_addr_r;
    logic [ADDR_W-1:0] rd_addr_r;
    logic [2*WIDTH-1:0] rd_word;

    // Input side
    if (LEAD != 0) begin : g_lead
      logic [WIDTH-1:0] lead_r;

      always_ff @(posedge i_clk) begin
        lead_r <= i_data;
      end

      assign ram_in = lead_r;
    end else begin : g_direct
      assign ram_in = i_data;
    end

    always_ff @(posedge i_clk) begin
      in_r <= ram_in;
      if (!write_r) begin
        hold_r <= in_r;
      end
    end

    // Alternate write and read cycles
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r   <= 1'b0;
        wr_addr_r <= '0;
        rd_addr_r <= ADDR_W'(DEPTH - WORD_LAG);
      end else begin
        write_r <= !write_r;
        if (write_r) begin
          wr_addr_r <= wr_addr_r + 1'b1;
          rd_addr_r <= rd_addr_r + 1'b1;
        end
      end
    end

    jdb_ram_sp #(
        .WIDTH(2 * WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (1'b1),
        .i_we   (write_r),
        .i_addr (write_r ? wr_addr_r : rd_addr_r),
        .i_wdata({in_r, hold_r}),
        .o_rdata(rd_word)
    );

    // The word read lands in a write cycle, and its older half leaves first
    always_ff @(posedge i_clk) begin
      out_r <= write_r ? rd_word[WIDTH-1:0] : rd_word[2*WIDTH-1:WIDTH];
    end

    assign o_data = out_r;

    if (WORD_LAG < 1) begin : g_too_short
      $error("jdb_fft_delay: DELAY too short for the RAM path");
    end

  end

`ifndef SYNTHESIS
  // Sampled delay check. We hold one input in every DELAY + 1 cycles and compare it with the
  // output DELAY cycles later, because a full copy of the line would slow the simulation.
  localparam int PROBE_W = $clog2(DELAY + 1);

  logic [PROBE_W-1:0] probe_age_r;
  logic [  WIDTH-1:0] probe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_age_r <= '0;
    end else if (probe_age_r == PROBE_W'(DELAY)) begin
      probe_age_r <= '0;
    end else begin
      probe_age_r <= probe_age_r + 1'b1;
    end
    if (probe_age_r == '0) begin
      probe_r <= i_data;
    end
  end

  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   probe_age_r == PROBE_W'(DELAY) |-> o_data == probe_r);
`endif

endmodule
