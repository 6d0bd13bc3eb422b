// Weighted least-squares solve for the common phase and delay of one symbol. We normalize
// the six pilot sums together on the weight sum, solve the 2x2 system by Cramer's rule with
// the reciprocal of the determinant, and take the quality from the weighted residual left
// after the fit. A solve runs once per symbol, so one multiplier and one reciprocal are
// sequenced through every step.
module jdb_track_solve #(
    parameter int SUM_W = 32,
    parameter int MIN_PILOTS = 4,
    localparam int PILOTS_W = 8,
    localparam int RESULT_W = 32,
    localparam int QUALITY_W = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic        [ PILOTS_W-1:0] i_pilots,
    input  logic signed [    SUM_W-1:0] i_s0,
    input  logic signed [    SUM_W-1:0] i_s1,
    input  logic signed [    SUM_W-1:0] i_s2,
    input  logic signed [    SUM_W-1:0] i_t0,
    input  logic signed [    SUM_W-1:0] i_t1,
    input  logic signed [    SUM_W-1:0] i_q,
    output logic                        o_done,
    output logic                        o_ok,
    output logic signed [ RESULT_W-1:0] o_phase,
    output logic signed [ RESULT_W-1:0] o_delay,
    output logic        [QUALITY_W-1:0] o_quality
);

  localparam int N_W = 24;
  localparam int N_TOP = N_W - 2;
  localparam int A_W = 26;
  localparam int B_W = 24;
  localparam int P_W = A_W + B_W;
  localparam int D_W = 2 * N_W;
  localparam int DET_TOP = N_W - 1;
  localparam int LEAD_W = $clog2(D_W);
  localparam int MANT_W = 18;
  localparam int RECIP_EXP_W = $clog2(N_W + 1);
  localparam int PHASE_SHIFT = 8;
  localparam int DELAY_SHIFT = 21;
  localparam int RESID_B_SHIFT = 18;
  localparam int RESID_SHIFT = 22;
  localparam int LOSS_SHIFT = 19;
  localparam logic [QUALITY_W:0] QUALITY_ONE = (QUALITY_W + 1)'(1) << QUALITY_W;
  localparam logic signed [D_W-1:0] NUM_MAX = D_W'((1 << (A_W - 1)) - 1);
  localparam logic signed [P_W-1:0] PHASE_MAX = P_W'({1'b0, {(RESULT_W - 1) {1'b1}}});

  typedef logic signed [N_W-1:0] norm_t;
  typedef logic signed [P_W-1:0] prod_t;
  typedef logic signed [D_W-1:0] det_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef enum logic [4:0] {
    SOLVE_IDLE,
    SOLVE_LEAD,
    SOLVE_NORM,
    SOLVE_MUL_A,
    SOLVE_WAIT_A,
    SOLVE_DET,
    SOLVE_DET_LEAD,
    SOLVE_DET_NORM,
    SOLVE_RECIP,
    SOLVE_MUL_B,
    SOLVE_WAIT_B,
    SOLVE_SCALE,
    SOLVE_MUL_C,
    SOLVE_WAIT_C,
    SOLVE_RESID_A,
    SOLVE_RESID_B,
    SOLVE_MUL_D,
    SOLVE_WAIT_D,
    SOLVE_QUALITY,
    SOLVE_DONE
  } solve_state_e;

  typedef enum logic [3:0] {
    OP_S0_S2,
    OP_S1_S1,
    OP_S2_T0,
    OP_S1_T1,
    OP_S0_T1,
    OP_S1_T0,
    OP_A,
    OP_B,
    OP_A_T0,
    OP_B_T1,
    OP_LOSS
  } op_e;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [D_W-1:0] value);
    return LEAD_W'(jdb_pkg::leading_one(jdb_pkg::LEAD_VALUE_W'(value)));
  endfunction

  solve_state_e state_r;
  solve_state_e state_nxt;
  logic fail_r;

  // Normalized sums, two at a time
  logic [LEAD_W-1:0] lead_r;
  logic [LEAD_W-1:0] norm_shift;
  sum_t norm_a_sum;
  sum_t norm_b_sum;
  norm_t norm_a;
  norm_t norm_b;

  // Products
  op_e op_r;
  op_e prod_op_r;
  logic mul_valid;
  logic signed [A_W-1:0] mul_a;
  logic signed [B_W-1:0] mul_b;
  logic prod_valid;
  prod_t prod;
  prod_t first_r;
  det_t det_r;
  det_t a_num_r;
  det_t b_num_r;
  logic [LEAD_W-1:0] det_lead_r;
  logic [LEAD_W-1:0] det_shift;
  logic [N_W-1:0] det_norm_r;
  det_t a_shifted;
  det_t b_shifted;
  logic signed [A_W-1:0] a_norm_r;
  logic signed [A_W-1:0] b_norm_r;

  // Reciprocals: the weight sum first, then the determinant
  logic recip_valid;
  logic [N_W-1:0] recip_x;
  logic recip_out_valid;
  logic [MANT_W-1:0] recip_mant;
  // Both operands are normalized, so the exponent is known without it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RECIP_EXP_W-1:0] recip_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic recip_zero;
  logic recip_count_r;
  logic [MANT_W-1:0] mant_s0_r;
  logic [MANT_W-1:0] mant_det_r;

  // Results
  prod_t a_prod_r;
  prod_t b_prod_r;
  prod_t loss_r;
  // The range checks use the head of the phase, and the delay is bounded by its numerator
  /* verilator lint_off UNUSEDSIGNAL */
  prod_t phase_wide;
  prod_t delay_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RESULT_W-1:0] phase_r;
  logic signed [RESULT_W-1:0] delay_r;
  prod_t resid_r;
  norm_t resid_norm;
  prod_t loss_shifted;
  logic [QUALITY_W-1:0] quality_r;
  logic ok_r;
  logic done_r;

  // Sequence. NORM, DET and the two RESID states only wait, which keeps a full solve at
  // 42 cycles.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SOLVE_IDLE: if (i_start) state_nxt = SOLVE_LEAD;
      SOLVE_LEAD: state_nxt = SOLVE_NORM;
      SOLVE_NORM: state_nxt = fail_r ? SOLVE_DONE : SOLVE_MUL_A;
      SOLVE_MUL_A: if (op_r == OP_S1_T0) state_nxt = SOLVE_WAIT_A;
      SOLVE_WAIT_A: if (prod_valid && (prod_op_r == OP_S1_T0)) state_nxt = SOLVE_DET;
      SOLVE_DET: state_nxt = SOLVE_DET_LEAD;
      SOLVE_DET_LEAD: state_nxt = SOLVE_DET_NORM;
      SOLVE_DET_NORM: state_nxt = fail_r ? SOLVE_DONE : SOLVE_RECIP;
      SOLVE_RECIP: begin
        if (recip_out_valid && recip_count_r) begin
          state_nxt = recip_zero ? SOLVE_DONE : SOLVE_MUL_B;
        end
      end
      SOLVE_MUL_B: if (op_r == OP_B) state_nxt = SOLVE_WAIT_B;
      SOLVE_WAIT_B: if (prod_valid && (prod_op_r == OP_B)) state_nxt = SOLVE_SCALE;
      SOLVE_SCALE: state_nxt = SOLVE_MUL_C;
      SOLVE_MUL_C: begin
        if (fail_r) begin
          state_nxt = SOLVE_DONE;
        end else if (op_r == OP_B_T1) begin
          state_nxt = SOLVE_WAIT_C;
        end
      end
      SOLVE_WAIT_C: if (prod_valid && (prod_op_r == OP_B_T1)) state_nxt = SOLVE_RESID_A;
      SOLVE_RESID_A: state_nxt = SOLVE_RESID_B;
      SOLVE_RESID_B: state_nxt = SOLVE_MUL_D;
      SOLVE_MUL_D: state_nxt = SOLVE_WAIT_D;
      SOLVE_WAIT_D: if (prod_valid) state_nxt = SOLVE_QUALITY;
      SOLVE_QUALITY: state_nxt = SOLVE_DONE;
      default: state_nxt = SOLVE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SOLVE_IDLE;
      op_r <= OP_S0_S2;
      prod_op_r <= OP_S0_S2;
      recip_count_r <= 1'b0;
      fail_r <= 1'b0;
      done_r <= 1'b0;
      ok_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= (state_r == SOLVE_DONE);
      if (state_r == SOLVE_DONE) begin
        ok_r <= !fail_r;
      end
      if (state_r == SOLVE_IDLE) begin
        op_r <= OP_S0_S2;
        prod_op_r <= OP_S0_S2;
        recip_count_r <= 1'b0;
        fail_r <= 1'b0;
      end else begin
        if (mul_valid) begin
          op_r <= op_e'(op_r + 1'b1);
        end
        if (prod_valid) begin
          prod_op_r <= op_e'(prod_op_r + 1'b1);
        end
        if (recip_out_valid) begin
          recip_count_r <= 1'b1;
        end
      end

      // Checks: enough weighted pilots, a usable determinant, the phase within half a turn
      case (state_r)
        SOLVE_LEAD: begin
          if ((i_pilots < PILOTS_W'(MIN_PILOTS)) || (i_s0 <= 0)) begin
            fail_r <= 1'b1;
          end
        end
        SOLVE_DET_LEAD: begin
          if ((det_r <= 0) || (lead_one(det_r) < LEAD_W'(DET_TOP))) begin
            fail_r <= 1'b1;
          end
        end
        SOLVE_DET_NORM: begin
          if ((a_shifted > NUM_MAX) || (a_shifted < -NUM_MAX) || (b_shifted > NUM_MAX)
              || (b_shifted < -NUM_MAX)) begin
            fail_r <= 1'b1;
          end
        end
        SOLVE_RECIP: begin
          if (recip_out_valid && recip_count_r && recip_zero) begin
            fail_r <= 1'b1;
          end
        end
        SOLVE_SCALE: begin
          if ((phase_wide > PHASE_MAX) || (phase_wide < -PHASE_MAX)) begin
            fail_r <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Normalize on the weight sum, which bounds every other sum. The sums are shifted here
  // as each operand is chosen, so they must be held from i_start to o_done.
  assign norm_shift = LEAD_W'(SUM_W - 2) - lead_r;

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_LEAD) begin
      lead_r <= lead_one(D_W'(i_s0));
    end
  end

  always_comb begin
    case (op_r)
      OP_S0_S2, OP_S0_T1: norm_a_sum = i_s0;
      OP_S1_S1, OP_S1_T1, OP_S1_T0: norm_a_sum = i_s1;
      OP_S2_T0: norm_a_sum = i_s2;
      default: norm_a_sum = i_q;
    endcase
  end

  always_comb begin
    case (op_r)
      OP_S0_S2: norm_b_sum = i_s2;
      OP_S1_S1: norm_b_sum = i_s1;
      OP_S2_T0, OP_S1_T0, OP_A_T0: norm_b_sum = i_t0;
      default: norm_b_sum = i_t1;
    endcase
  end

  assign norm_a = norm_t'((norm_a_sum <<< norm_shift) >>> (SUM_W - N_W));
  assign norm_b = norm_t'((norm_b_sum <<< norm_shift) >>> (SUM_W - N_W));

  // Shared multiplier
  assign mul_valid = (state_r == SOLVE_MUL_A) || (state_r == SOLVE_MUL_B)
      || ((state_r == SOLVE_MUL_C) && !fail_r) || (state_r == SOLVE_MUL_D);

  always_comb begin
    case (op_r)
      OP_S0_S2, OP_S1_S1, OP_S2_T0, OP_S1_T1, OP_S0_T1, OP_S1_T0: begin
        mul_a = A_W'(norm_a);
        mul_b = B_W'(norm_b);
      end
      OP_A: begin
        mul_a = a_norm_r;
        mul_b = $signed(B_W'(mant_det_r));
      end
      OP_B: begin
        mul_a = b_norm_r;
        mul_b = $signed(B_W'(mant_det_r));
      end
      OP_A_T0: begin
        mul_a = A_W'(phase_r >>> (RESULT_W - RESID_SHIFT));
        mul_b = B_W'(norm_b);
      end
      OP_B_T1: begin
        mul_a = A_W'(b_prod_r >>> RESID_B_SHIFT);
        mul_b = B_W'(norm_b);
      end
      default: begin
        mul_a = A_W'(resid_norm);
        mul_b = $signed(B_W'(mant_s0_r));
      end
    endcase
  end

  jdb_track_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_valid(prod_valid),
      .o_p    (prod)
  );

  // Products in pairs: the determinant and the numerators are taken as the second of each
  // pair arrives, and the weighted residual as a T0 and b T1 arrive
  always_ff @(posedge i_clk) begin
    if (prod_valid) begin
      case (prod_op_r)
        OP_S0_S2, OP_S2_T0, OP_S0_T1: first_r <= prod;
        OP_S1_S1: det_r <= det_t'(first_r - prod);
        OP_S1_T1: a_num_r <= det_t'(first_r - prod);
        OP_S1_T0: b_num_r <= det_t'(first_r - prod);
        OP_A: a_prod_r <= prod;
        OP_B: b_prod_r <= prod;
        OP_A_T0: resid_r <= (prod_t'(norm_a) <<< RESID_SHIFT) - prod;
        OP_B_T1: resid_r <= resid_r - prod;
        default: loss_r <= prod;
      endcase
    end
  end

  // Common normalization of the determinant and the numerators
  assign det_shift = det_lead_r - LEAD_W'(DET_TOP);
  assign a_shifted = a_num_r >>> det_shift;
  assign b_shifted = b_num_r >>> det_shift;

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_DET_LEAD) begin
      det_lead_r <= lead_one(det_r);
    end
    if (state_r == SOLVE_DET_NORM) begin
      det_norm_r <= N_W'(det_r >> det_shift);
      a_norm_r   <= A_W'(a_shifted);
      b_norm_r   <= A_W'(b_shifted);
    end
  end

  // The normalized determinant lies in [2^23, 2^24), so its reciprocal exponent is fixed
  assign recip_valid = ((state_r == SOLVE_MUL_A) && (op_r == OP_S0_S2))
      || ((state_r == SOLVE_DET_NORM) && !fail_r);
  assign recip_x = (state_r == SOLVE_MUL_A) ? N_W'(norm_a) : N_W'(det_r >> det_shift);

  jdb_recip #(
      .IN_W (N_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(recip_valid),
      .i_x    (recip_x),
      .o_valid(recip_out_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (recip_out_valid && (state_r != SOLVE_IDLE)) begin
      if (recip_count_r) begin
        mant_det_r <= recip_mant;
      end else begin
        mant_s0_r <= recip_mant;
      end
    end
  end

  // Phase in turns times 2^32 and delay in samples times 2^19. The residual's b T1 takes
  // b times 2^22 from the product itself, so the quality keeps its precision.
  assign phase_wide = a_prod_r >>> PHASE_SHIFT;
  assign delay_wide = b_prod_r >>> DELAY_SHIFT;

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_SCALE) begin
      phase_r <= phase_wide[RESULT_W-1:0];
      delay_r <= delay_wide[RESULT_W-1:0];
    end
  end

  // Weighted residual left by the fit: Q - a T0 - b T1
  assign resid_norm   = (resid_r < 0) ? '0 : norm_t'(resid_r >>> RESID_SHIFT);
  assign loss_shifted = loss_r >>> LOSS_SHIFT;

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_QUALITY) begin
      if (loss_shifted >= prod_t'(QUALITY_ONE)) begin
        quality_r <= '0;
      end else if (loss_shifted == '0) begin
        quality_r <= '1;
      end else begin
        quality_r <= QUALITY_W'(QUALITY_ONE - (QUALITY_W + 1)'(loss_shifted));
      end
    end
    if (state_r == SOLVE_LEAD) begin
      quality_r <= '0;
    end
  end

  assign o_done = done_r;
  assign o_ok = ok_r;
  assign o_phase = phase_r;
  assign o_delay = delay_r;
  assign o_quality = quality_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SOLVE_IDLE);

  a_weight_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SOLVE_MUL_A && op_r == OP_S0_S2 |-> norm_a[N_W-1:N_TOP] == 2'b01);

  a_sums_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != SOLVE_IDLE |-> $stable(
      {i_pilots, i_s0, i_s1, i_s2, i_t0, i_t1, i_q}
  ));

  a_det_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SOLVE_RECIP |-> det_norm_r[N_W-1]);

  // Products land only in the states that take them
  a_product_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prod_valid |-> state_r inside {
      SOLVE_MUL_A, SOLVE_WAIT_A, SOLVE_WAIT_B, SOLVE_WAIT_C, SOLVE_WAIT_D});
`endif

endmodule
