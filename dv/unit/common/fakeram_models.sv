// Simulation models of the ASAP7 fakeram macros behind the RAM wrappers. The single-port
// macros return the old word during a write and scramble their output on idle cycles, so the
// wrappers must hold their own read data. A register file read of the word written in the
// same cycle returns a random word, because the macro leaves that read undefined.

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= ~rd_out;
    end
  end
endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= ~rd_out;
    end
  end
endmodule

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);
  logic [63:0] mem[128];
  int collisions = 0;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Both ports run on one clock in the wrappers, so a same-edge collision is visible here
  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
      rdata_out  <= {$urandom(), $urandom()};
      collisions <= collisions + 1;
    end else begin
      rdata_out <= ren_in ? mem[raddr_in] : ~rdata_out;
    end
  end

  final begin
    if (collisions != 0) begin
      $display("NOTE %m: %0d reads of the word being written", collisions);
    end
  end
endmodule

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);
  logic [63:0] mem[64];
  int collisions = 0;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Both ports run on one clock in the wrappers, so a same-edge collision is visible here
  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
      rdata_out  <= {$urandom(), $urandom()};
      collisions <= collisions + 1;
    end else begin
      rdata_out <= ren_in ? mem[raddr_in] : ~rdata_out;
    end
  end

  final begin
    if (collisions != 0) begin
      $display("NOTE %m: %0d reads of the word being written", collisions);
    end
  end
endmodule
