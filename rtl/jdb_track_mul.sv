// Pipelined signed multiplier, split in two partial products on the B operand
module jdb_track_mul #(
    parameter int A_W = 24,
    parameter int B_W = 24,
    localparam int P_W = A_W + B_W,
    localparam int LATENCY = 3
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic                  o_valid,
    output logic signed [P_W-1:0] o_p
);

  localparam int LO_W = B_W / 2;
  localparam int HI_W = B_W - LO_W;
  localparam int HI_P_W = A_W + HI_W;
  localparam int LO_P_W = A_W + LO_W + 1;

  logic [LATENCY-1:0] valid_r;
  logic signed [A_W-1:0] a_r;
  logic signed [B_W-1:0] b_r;
  logic signed [HI_P_W-1:0] hi_r;
  logic signed [LO_P_W-1:0] lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Operands
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  // Partial products
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      hi_r <= a_r * $signed(b_r[B_W-1:LO_W]);
      lo_r <= a_r * $signed({1'b0, b_r[LO_W-1:0]});
    end
  end

  // Sum
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      o_p <= (P_W'(hi_r) <<< LO_W) + P_W'(lo_r);
    end
  end

  assign o_valid = valid_r[LATENCY-1];

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_p == $past(
      P_W'(i_a) * P_W'(i_b), LATENCY
  ));

  a_no_spurious_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> $past(i_valid));
`endif

endmodule
