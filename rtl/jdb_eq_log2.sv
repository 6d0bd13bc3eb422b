// Base-2 logarithm of an unsigned value in Q.8, from a leading-one detect and a table
module jdb_eq_log2
  import jdb_eq_log2_pkg::*;
#(
    parameter int IN_W = 36,
    localparam int POS_W = $clog2(IN_W),
    localparam int LOG_W = POS_W + LOG2_OUT_FRAC,
    localparam int LATENCY = 3
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_x,
    output logic             o_valid,
    output logic [LOG_W-1:0] o_log,
    output logic             o_zero
);

  logic [LATENCY-1:0] valid_r;
  logic [IN_W-1:0] x_r;
  logic [POS_W-1:0] lead;
  logic [POS_W-1:0] lead_r;
  logic [POS_W-1:0] lead_2_r;
  logic zero_r;
  logic zero_2_r;
  // Only the bits under the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_W-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOG2_FRAC_BITS-1:0] frac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Leading one
  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (i_x[b]) begin
        lead = POS_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_r <= i_x;
    lead_r <= lead;
    zero_r <= (i_x == '0);
  end

  // Bits below the leading one
  assign aligned = x_r << (POS_W'(IN_W - 1) - lead_r);

  always_ff @(posedge i_clk) begin
    frac_r   <= aligned[IN_W-2-:LOG2_FRAC_BITS];
    lead_2_r <= lead_r;
    zero_2_r <= zero_r;
  end

  // Integer part and table. The table holds the log of each interval's midpoint, so the
  // error stays within 0.012 (about 0.15 quarter-decibel steps).
  always_ff @(posedge i_clk) begin
    o_log  <= {lead_2_r, LOG2_TABLE[frac_r]};
    o_zero <= zero_2_r;
  end

  assign o_valid = valid_r[LATENCY-1];

  if (IN_W < LOG2_FRAC_BITS + 2) begin : g_bad_width
    $error("jdb_eq_log2: IN_W too small");
  end

`ifndef SYNTHESIS
  function automatic logic [POS_W-1:0] floor_log2(input logic [IN_W-1:0] value);
    return POS_W'($clog2({1'b0, value} + 1'b1) - 1);
  endfunction

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ##LATENCY o_zero == ($past(i_x, LATENCY) == '0));

  // The integer part is the position of the leading one
  a_integer_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_x != '0 |-> ##LATENCY o_log[LOG_W-1-:POS_W] == floor_log2($past(i_x, LATENCY)));
`endif

endmodule
