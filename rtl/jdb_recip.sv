// Pipelined reciprocal of an unsigned integer as mantissa and exponent. Three stages
// find the leading one and normalize (whole bytes, then bits), a generated table gives
// a 12-bit seed from the top mantissa bits, and one Newton-Raphson step
// y1 = y0 (2 - m y0) takes it to full precision with one multiply per stage.
module jdb_recip
  import jdb_recip_seed_pkg::*;
#(
    parameter int IN_W = 32,
    parameter int OUT_W = 18,
    localparam int EXP_W = $clog2(IN_W + 1),
    localparam int LATENCY = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_x,
    output logic             o_valid,
    output logic [OUT_W-1:0] o_mant,
    output logic [EXP_W-1:0] o_shift,
    output logic             o_zero
);

  localparam int BYTE_W = 8;
  localparam int BIT_IDX_W = $clog2(BYTE_W);
  localparam int BYTES = (IN_W + BYTE_W - 1) / BYTE_W;
  localparam int PAD_W = BYTE_W * BYTES;
  localparam int BYTE_IDX_W = (BYTES > 1) ? $clog2(BYTES) : 1;
  localparam int LZ_W = $clog2(PAD_W);
  localparam int GUARD = 4;
  localparam int MANT_W = OUT_W + GUARD;
  localparam int T_FRAC = OUT_W + GUARD;
  localparam int P_FRAC = MANT_W - 1 + SEED_W;
  localparam int P_W = P_FRAC + 1;
  localparam int Y_FRAC = SEED_W + T_FRAC;
  localparam int Y_W = Y_FRAC + 1;
  localparam int DROP = Y_FRAC - (OUT_W - 1);
  localparam int HEAD_W = Y_W - DROP;

  // Round to nearest and add a quarter LSB, because the iteration always lands low
  localparam logic [Y_W-1:0] ROUND = (Y_W'(1) << (DROP - 1)) + (Y_W'(1) << (DROP - 2));
  localparam logic [OUT_W-1:0] ONE = OUT_W'(1) << (OUT_W - 1);
  localparam logic [T_FRAC+1:0] TWO = (T_FRAC + 2)'(1) << (T_FRAC + 1);

  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-2:0] zero_r;

  logic [BYTES-1:0] byte_nonzero;
  logic [PAD_W-1:0] x_pad;
  logic [PAD_W-1:0] x_byte_r;
  logic [BYTE_IDX_W-1:0] lead_bytes;
  logic [BYTE_IDX_W-1:0] lead_bytes_r;
  logic [PAD_W-1:0] x_bit_r;
  logic [LZ_W-1:0] lead_zeros_r;
  logic [BIT_IDX_W-1:0] lead_bits;
  logic [PAD_W-1:0] norm;
  logic [PAD_W-1:0] norm_r;
  logic [7:3][EXP_W-1:0] shift_r;

  // Only the top mantissa bits feed the iteration
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W+MANT_W-1:0] norm_ext;
  logic [P_W+1:0] product;
  logic [Y_W-1:0] y_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [MANT_W-1:0] mant;
  logic [MANT_W-1:0] mant_r;
  logic [6:4][SEED_W-1:0] seed_r;
  logic [T_FRAC:0] p_r;
  logic [T_FRAC+1:0] t_r;
  logic [Y_W-1:0] y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // Stage 1: leading zero bytes
  assign x_pad = PAD_W'(i_x) << (PAD_W - IN_W);

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      byte_nonzero[b] = |x_pad[BYTE_W*b+:BYTE_W];
    end
    lead_bytes = BYTE_IDX_W'(BYTES - 1);
    for (int b = 0; b < BYTES; b++) begin
      if (byte_nonzero[b]) begin
        lead_bytes = BYTE_IDX_W'(BYTES - 1 - b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_byte_r <= x_pad;
      lead_bytes_r <= lead_bytes;
      zero_r[0] <= ~|byte_nonzero;
    end
  end

  // Stage 2: byte shift
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      x_bit_r <= x_byte_r << (BYTE_W * lead_bytes_r);
      lead_zeros_r <= LZ_W'(BYTE_W * lead_bytes_r);
      zero_r[1] <= zero_r[0];
    end
  end

  // Stage 3: bit shift and exponent
  always_comb begin
    lead_bits = BIT_IDX_W'(BYTE_W - 1);
    for (int b = 0; b < BYTE_W; b++) begin
      if (x_bit_r[PAD_W-BYTE_W+b]) begin
        lead_bits = BIT_IDX_W'(BYTE_W - 1 - b);
      end
    end
    norm = x_bit_r << lead_bits;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      norm_r <= norm;
      shift_r[3] <= EXP_W'(IN_W - 1) - EXP_W'(lead_zeros_r) - EXP_W'(lead_bits);
      zero_r[2] <= zero_r[1];
    end
  end

  // Stage 4: seed
  assign norm_ext = {norm_r, MANT_W'(0)};
  assign mant = norm_ext[PAD_W+MANT_W-1-:MANT_W];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      mant_r <= mant;
      seed_r[4] <= recip_seed(mant[MANT_W-2-:SEED_INDEX_W]);
      shift_r[4] <= shift_r[3];
      zero_r[3] <= zero_r[2];
    end
  end

  // Stage 5: p = m y0, near one
  assign product = (P_W + 2)'(mant_r) * (P_W + 2)'(seed_r[4]);

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      p_r <= product[P_FRAC-:T_FRAC+1];
      seed_r[5] <= seed_r[4];
      shift_r[5] <= shift_r[4];
      zero_r[4] <= zero_r[3];
    end
  end

  // Stage 6: t = 2 - p
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      t_r <= TWO - (T_FRAC + 2)'(p_r);
      seed_r[6] <= seed_r[5];
      shift_r[6] <= shift_r[5];
      zero_r[5] <= zero_r[4];
    end
  end

  // Stage 7: y1 = y0 t
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      y_r <= Y_W'(seed_r[6]) * Y_W'(t_r);
      shift_r[7] <= shift_r[6];
      zero_r[6] <= zero_r[5];
    end
  end

  // Stage 8: round and clamp to one
  assign y_rounded = y_r + ROUND;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      if (y_rounded[Y_W-1:DROP] > HEAD_W'(ONE)) begin
        o_mant <= ONE;
      end else begin
        o_mant <= OUT_W'(y_rounded[Y_W-1:DROP]);
      end
      o_shift <= shift_r[7];
      o_zero  <= zero_r[6];
    end
  end

  assign o_valid = valid_r[LATENCY-1];

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  a_no_extra_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LATENCY));

  a_mant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_x != '0 |-> ##LATENCY
                   !o_zero && o_mant <= ONE && o_mant >= (ONE >> 1));

  a_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_x == '0 |-> ##LATENCY o_zero);
`endif

endmodule
