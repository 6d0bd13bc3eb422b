// Pilot reference expansion of the shadow CP list. After any write that can change them, we
// walk the list, jump the CP LFSR up to eight steps a cycle to each entry's subcarrier, and
// store the entry's reference bit and its exclusion bit beside it, so pass 1 never steps an
// LFSR. A restart during a walk begins again from entry 0.
module jdb_map_expand
  import jdb_pkg::*;
  import jdb_map_lfsr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input bank_cfg_t i_cfg,
    output logic [CP_PTR_W-1:0] o_cp_ptr,
    input sc_index_t i_cp_index,
    output logic o_word_rd,
    output logic [MAP_ADDR_W-1:0] o_word_addr,
    input logic i_word_grant,
    input logic [MAP_WORD_W-1:0] i_word_data,
    output logic o_ref_wr,
    output logic [CP_PTR_W-1:0] o_ref_ptr,
    output logic o_ref_bit,
    output logic o_excl_wr,
    output logic [CP_PTR_W-1:0] o_excl_ptr,
    output logic o_excl_bit,
    output logic o_busy
);

  localparam int POS_W = IDX_W + 1;
  localparam int WORD_BITS = $clog2(MAP_WORD_W);
  localparam int STEP_W = $clog2(JUMP);

  typedef enum logic [1:0] {
    EXPAND_IDLE  = 2'd0,
    EXPAND_LOAD  = 2'd1,
    EXPAND_SEEK  = 2'd2,
    EXPAND_DRAIN = 2'd3
  } expand_state_e;

  expand_state_e state_r;
  logic excl1_r;
  logic excl2_r;
  logic [STEP_W-1:0] finish_steps;
  logic [CP_PTR_W-1:0] ptr1_r;
  logic [WORD_BITS-1:0] bit1_r;
  logic [CP_PTR_W-1:0] ptr2_r;
  logic bit2_r;
  logic [CP_PTR_W-1:0] ptr_r;
  sc_index_t target_r;
  logic [LFSR_W-1:0] lfsr_r;
  logic [POS_W-1:0] pos_r;

  // Up to eight steps ahead of the current state
  logic [LFSR_W-1:0] mask;
  logic [JUMP:0][LFSR_W-1:0] ahead;
  logic [POS_W-1:0] distance;
  logic behind;
  logic far;
  logic finish;

  assign mask = length_mask(i_cfg.cp_lfsr.length);
  assign distance = POS_W'(target_r) - pos_r;
  assign behind = (POS_W'(target_r) < pos_r);
  assign far = !behind && (distance >= POS_W'(JUMP));
  assign finish = (state_r == EXPAND_SEEK) && !behind && !far && i_word_grant;

  assign ahead[0] = lfsr_r;
  for (genvar i = 0; i < JUMP; i++) begin : g_ahead
    assign ahead[i+1] = step(ahead[i], i_cfg.cp_lfsr.poly, mask);
  end

  assign o_cp_ptr = ptr_r;
  assign o_word_rd = (state_r == EXPAND_SEEK) && !behind && !far;
  assign o_word_addr = target_r[IDX_W-1:WORD_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= EXPAND_IDLE;
      ptr_r    <= '0;
      pos_r    <= '0;
      target_r <= '0;
      lfsr_r   <= '0;
    end else if (i_restart) begin
      state_r <= EXPAND_LOAD;
      ptr_r   <= '0;
      pos_r   <= '0;
      lfsr_r  <= i_cfg.cp_lfsr.seed & mask;
    end else begin
      unique case (state_r)
        EXPAND_IDLE: begin
        end
        EXPAND_LOAD: begin
          if ({1'b0, ptr_r} >= (CP_PTR_W + 1)'(i_cfg.cp_count)) begin
            state_r <= EXPAND_DRAIN;
          end else begin
            target_r <= i_cp_index;
            state_r  <= EXPAND_SEEK;
          end
        end
        EXPAND_SEEK: begin
          if (behind) begin
            lfsr_r <= i_cfg.cp_lfsr.seed & mask;
            pos_r  <= '0;
          end else if (far) begin
            lfsr_r <= ahead[JUMP];
            pos_r  <= pos_r + POS_W'(JUMP);
          end else if (finish) begin
            ptr_r   <= ptr_r + 1'b1;
            state_r <= EXPAND_LOAD;
          end
        end
        EXPAND_DRAIN: begin
          if (!excl1_r && !excl2_r) begin
            state_r <= EXPAND_IDLE;
          end
        end
        default: state_r <= EXPAND_IDLE;
      endcase
    end
  end

  // Reference bit written at once, exclusion bit after the bitmap read
  assign finish_steps = distance[STEP_W-1:0];
  assign o_ref_wr = finish && !i_restart;
  assign o_ref_ptr = ptr_r;
  assign o_ref_bit = ref_bit(ahead[finish_steps], mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      excl1_r <= 1'b0;
      excl2_r <= 1'b0;
    end else begin
      excl1_r <= finish && !i_restart;
      excl2_r <= excl1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ptr1_r <= ptr_r;
    bit1_r <= target_r[WORD_BITS-1:0];
    ptr2_r <= ptr1_r;
    bit2_r <= i_word_data[bit1_r];
  end

  assign o_excl_wr = excl2_r;
  assign o_excl_ptr = ptr2_r;
  assign o_excl_bit = bit2_r;
  assign o_busy = (state_r != EXPAND_IDLE) || excl1_r || excl2_r;

  // Only the CP count and LFSR fields are read here
  logic unused_ok;
  assign unused_ok = &{1'b0, i_cfg};

`ifndef SYNTHESIS
  a_finish_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> ptr_r < CP_PTR_W'(CP_MAX));
  a_no_jump_past :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EXPAND_SEEK) && far |-> pos_r + POS_W'(JUMP) <= POS_W'(target_r));
`endif

endmodule
