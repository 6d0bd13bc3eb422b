// Scattered-pilot pattern index and first pilot residue of the symbol in pass 2. Pilot lock
// names one symbol's index, which becomes the anchor. At every pass-2 start we work out
// j = (j0 + m - m0) mod period and the residue (offset + shift * j) mod spacing for that
// symbol alone, each by a 17-step restoring reduction, and move the anchor to it. The
// result is ready long before the first beat, and symbols that are dropped or freed
// without passes leave nothing behind. A return to SEARCH forgets the anchor but lets the
// symbol already in its pass finish with its own result.
module jdb_map_phase
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_p2_start,
    input frame_tag_t i_p2_tag,
    input logic i_p2_first,
    input logic i_sp_phase_valid,
    input logic [SP_POS_W-1:0] i_sp_phase,
    output logic o_sp_ok,
    output logic [SP_POS_W-1:0] o_sp_residue
);

  localparam int PHASE_W = SP_POS_W;
  localparam int RED_W = 17;
  localparam int WIDE_W = RED_W + PHASE_W;
  localparam int STEP_W = 5;

  // Start, two reductions of RED_W steps, product and sum
  localparam int CALC_CYCLES = 2 * RED_W + 3;

  typedef enum logic [2:0] {
    CALC_IDLE = 3'd0,
    CALC_INDEX = 3'd1,
    CALC_PRODUCT = 3'd2,
    CALC_SUM = 3'd3,
    CALC_RESIDUE = 3'd4
  } calc_state_e;

  // Anchor
  logic known_r;
  sym_num_t anchor_symbol_r;
  logic [PHASE_W-1:0] anchor_index_r;
  logic searching;
  logic searched_r;

  assign searching = (i_state == CH_SEARCH);

  // The reorder decides at the end of pass 1 whether a symbol is output, from the state of
  // the cycle before its pass-2 start. We judge SEARCH from that same cycle, so a symbol
  // that is output never loses its work to a return to SEARCH in its start cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      searched_r <= 1'b1;
    end else begin
      searched_r <= searching;
    end
  end

  // A new anchor always names the symbol in pass 2, so it restarts the work for that symbol
  logic start;
  sym_num_t base_symbol;
  logic [PHASE_W-1:0] base_index;
  sym_num_t distance;

  assign start = !searched_r && (i_sp_phase_valid || (i_p2_start && known_r));
  assign base_symbol = i_sp_phase_valid ? i_p2_tag.symbol : anchor_symbol_r;
  assign base_index = i_sp_phase_valid ? i_sp_phase : anchor_index_r;

  // The distance is unsigned because pass 2 runs in symbol order and SEARCH forgets the
  // anchor. A stall of 65,536 symbols or more wraps it and leaves j off by 65,536 mod the
  // period, which is nothing for a power-of-two period.
  assign distance = i_p2_tag.symbol - base_symbol;

  // Serial reduction
  calc_state_e calc_r;
  sym_num_t symbol_r;
  logic bank_r;
  logic [WIDE_W-1:0] value_r;
  logic [STEP_W-1:0] step_r;
  logic [PHASE_W-1:0] index_r;
  logic [RED_W-1:0] product_r;
  bank_cfg_t cfg;
  logic [WIDE_W-1:0] divisor;
  logic [WIDE_W-1:0] shifted;
  logic [WIDE_W-1:0] residue_final;
  logic calc_done;

  assign cfg = i_bank_cfg[bank_r];
  assign divisor = (calc_r == CALC_INDEX) ? WIDE_W'(cfg.sp_period) : WIDE_W'(cfg.sp_spacing);
  assign shifted = divisor << step_r;
  assign residue_final = (value_r >= shifted) ? value_r - shifted : value_r;
  assign calc_done = (calc_r == CALC_RESIDUE) && (step_r == '0);

  // Work under way runs to its end through a return to SEARCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r <= CALC_IDLE;
      step_r <= '0;
    end else if (start) begin
      calc_r <= CALC_INDEX;
      step_r <= STEP_W'(RED_W - 1);
    end else begin
      unique case (calc_r)
        CALC_IDLE: ;
        CALC_INDEX: begin
          if (step_r == '0) begin
            calc_r <= CALC_PRODUCT;
          end else begin
            step_r <= step_r - 1'b1;
          end
        end
        CALC_PRODUCT: calc_r <= CALC_SUM;
        CALC_SUM: begin
          step_r <= STEP_W'(RED_W - 1);
          calc_r <= CALC_RESIDUE;
        end
        CALC_RESIDUE: begin
          if (step_r == '0) begin
            calc_r <= CALC_IDLE;
          end else begin
            step_r <= step_r - 1'b1;
          end
        end
        default: calc_r <= CALC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_r <= '0;
      bank_r   <= 1'b0;
      index_r  <= '0;
    end else if (start) begin
      symbol_r <= i_p2_tag.symbol;
      bank_r   <= i_p2_tag.cfg_bank;
    end else if (calc_r == CALC_PRODUCT) begin
      index_r <= value_r[PHASE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      value_r <= WIDE_W'(base_index) + WIDE_W'(distance);
    end else begin
      unique case (calc_r)
        CALC_INDEX, CALC_RESIDUE: begin
          if (value_r >= shifted) begin
            value_r <= value_r - shifted;
          end
        end
        CALC_PRODUCT: begin
          product_r <= RED_W'(cfg.sp_shift * value_r[PHASE_W-1:0]);
        end
        CALC_SUM: value_r <= WIDE_W'(product_r) + WIDE_W'(cfg.sp_offset);
        default:  ;
      endcase
    end
  end

  // Anchor moves to each finished symbol so that distances stay short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
      anchor_symbol_r <= '0;
      anchor_index_r <= '0;
    end else if (searching) begin
      known_r <= 1'b0;
    end else if (i_sp_phase_valid) begin
      known_r <= 1'b1;
      anchor_symbol_r <= i_p2_tag.symbol;
      anchor_index_r <= i_sp_phase;
    end else if (calc_done) begin
      anchor_symbol_r <= symbol_r;
      anchor_index_r  <= index_r;
    end
  end

  // Result for the symbol in pass 2, held until the next pass starts
  logic ok_r;
  logic [PHASE_W-1:0] residue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r <= 1'b0;
    end else if (i_p2_start || start) begin
      ok_r <= 1'b0;
    end else if (calc_done) begin
      ok_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (calc_done) begin
      residue_r <= residue_final[PHASE_W-1:0];
    end
  end

  assign o_sp_ok = ok_r;
  assign o_sp_residue = residue_r;

  // Only the symbol number and bank of the tag are read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_p2_tag, cfg, residue_final};

`ifndef SYNTHESIS
  // Whether the anchor was known when pass 2 of this symbol started
  logic known_at_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_at_start_r <= 1'b0;
    end else if (i_p2_start) begin
      known_at_start_r <= known_r && !searched_r && !i_sp_phase_valid;
    end else if (i_sp_phase_valid) begin
      known_at_start_r <= 1'b0;
    end
  end

  a_setup_covers_calc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_start |-> ##1 !i_p2_first [* CALC_CYCLES]);

  // Also after a return to SEARCH during the set-up
  a_ready_at_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_first && known_at_start_r |-> calc_r == CALC_IDLE && ok_r);

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r < STEP_W'(RED_W));
`endif

endmodule
