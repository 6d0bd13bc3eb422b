// Scattered-pilot phase of the symbols in flight. Every symbol the window tags gets an entry,
// and once the pattern phase is known a serial unit works out, entry by entry, the pattern
// index j = (j0 + m - m0) mod period and the first pilot residue (offset + shift * j) mod
// spacing, each by a 17-step restoring reduction. Pass 2 looks its symbol up at the start.
module jdb_map_phase
  import jdb_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_sym_start,
    input frame_tag_t i_sym_tag,
    input logic i_sym_done,
    input logic i_sp_phase_valid,
    input logic [8:0] i_sp_phase,
    input frame_tag_t i_p2_tag,
    output logic o_sp_ok,
    output logic [8:0] o_sp_residue
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int PHASE_W = 9;
  localparam int RED_W = 17;
  localparam int WIDE_W = RED_W + PHASE_W;
  localparam int STEP_W = 5;

  typedef struct packed {
    sym_num_t symbol;
    logic bank;
    logic ok;
    logic [PHASE_W-1:0] residue;
  } entry_t;

  typedef enum logic [2:0] {
    CALC_IDLE = 3'd0,
    CALC_INDEX = 3'd1,
    CALC_PRODUCT = 3'd2,
    CALC_SUM = 3'd3,
    CALC_RESIDUE = 3'd4
  } calc_state_e;

  // Entries in flight, in window order
  entry_t entry_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W:0] count_r;
  logic [PTR_W-1:0] walk_ptr_r;
  logic [PTR_W:0] walk_left_r;
  logic push;
  logic pop;
  logic restart;

  assign push = i_sym_start && (count_r != (PTR_W + 1)'(DEPTH));
  assign pop  = i_sym_done && (count_r != '0);

  // Phase anchor
  logic known_r;
  sym_num_t anchor_symbol_r;
  logic [PHASE_W-1:0] anchor_index_r;

  assign restart = i_sp_phase_valid || (i_state == CH_SEARCH);

  // Serial reduction
  calc_state_e calc_r;
  logic [WIDE_W-1:0] value_r;
  logic [STEP_W-1:0] step_r;
  logic [PHASE_W-1:0] index_r;
  logic [RED_W-1:0] product_r;
  entry_t walk_entry;
  bank_cfg_t walk_cfg;
  sym_num_t walk_distance;
  logic [WIDE_W-1:0] divisor;
  logic [WIDE_W-1:0] shifted;
  logic walk_popped;
  logic calc_done;

  assign walk_entry = entry_r[walk_ptr_r];
  assign walk_cfg = i_bank_cfg[walk_entry.bank];
  assign walk_distance = walk_entry.symbol - anchor_symbol_r;
  assign divisor = (calc_r == CALC_INDEX) ? WIDE_W'(walk_cfg.sp_period) : WIDE_W'(walk_cfg.sp_spacing);
  assign shifted = divisor << step_r;
  assign walk_popped = pop && (walk_ptr_r == rd_ptr_r) && (walk_left_r != '0);
  assign calc_done = (calc_r == CALC_RESIDUE) && (step_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r <= CALC_IDLE;
      step_r <= '0;
    end else if (restart || walk_popped) begin
      calc_r <= CALC_IDLE;
    end else begin
      unique case (calc_r)
        CALC_IDLE: begin
          if (known_r && (walk_left_r != '0)) begin
            if (walk_distance[SYM_W-1]) begin
              calc_r <= CALC_IDLE;
            end else begin
              calc_r  <= CALC_INDEX;
              value_r <= WIDE_W'(anchor_index_r) + WIDE_W'(walk_distance);
              step_r  <= STEP_W'(RED_W - 1);
            end
          end
        end
        CALC_INDEX: begin
          if (value_r >= shifted) begin
            value_r <= value_r - shifted;
          end
          if (step_r == '0) begin
            calc_r <= CALC_PRODUCT;
          end else begin
            step_r <= step_r - 1'b1;
          end
        end
        CALC_PRODUCT: begin
          index_r <= value_r[PHASE_W-1:0];
          product_r <= RED_W'(walk_cfg.sp_shift * value_r[PHASE_W-1:0]);
          calc_r <= CALC_SUM;
        end
        CALC_SUM: begin
          value_r <= WIDE_W'(product_r) + WIDE_W'(walk_cfg.sp_offset);
          step_r  <= STEP_W'(RED_W - 1);
          calc_r  <= CALC_RESIDUE;
        end
        CALC_RESIDUE: begin
          if (value_r >= shifted) begin
            value_r <= value_r - shifted;
          end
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

  logic [WIDE_W-1:0] residue_final;
  logic skip;

  assign residue_final = (value_r >= shifted) ? value_r - shifted : value_r;
  assign skip = (calc_r == CALC_IDLE) && known_r && (walk_left_r != '0) && walk_distance[SYM_W-1];

  // Anchor moves to each finished entry so that distances stay short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
      anchor_symbol_r <= '0;
      anchor_index_r <= '0;
    end else if (i_state == CH_SEARCH) begin
      known_r <= 1'b0;
    end else if (i_sp_phase_valid) begin
      known_r <= 1'b1;
      anchor_symbol_r <= i_p2_tag.symbol;
      anchor_index_r <= i_sp_phase;
    end else if (calc_done && !walk_popped) begin
      anchor_symbol_r <= walk_entry.symbol;
      anchor_index_r  <= index_r;
    end
  end

  // Queue and walk pointers
  logic walk_step;

  assign walk_step = (calc_done || skip) && !walk_popped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      walk_ptr_r <= '0;
      walk_left_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);

      if (restart) begin
        walk_ptr_r  <= pop ? rd_ptr_r + 1'b1 : rd_ptr_r;
        walk_left_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      end else if (walk_popped || walk_step) begin
        walk_ptr_r  <= walk_ptr_r + 1'b1;
        walk_left_r <= walk_left_r - 1'b1 + (PTR_W + 1)'(push);
      end else begin
        walk_left_r <= walk_left_r + (PTR_W + 1)'(push);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!i_rst_n || restart) begin
        entry_r[i].ok <= 1'b0;
      end else if (push && (wr_ptr_r == PTR_W'(i))) begin
        entry_r[i].symbol <= i_sym_tag.symbol;
        entry_r[i].bank <= i_sym_tag.cfg_bank;
        entry_r[i].ok <= 1'b0;
      end else if (calc_done && !walk_popped && (walk_ptr_r == PTR_W'(i))) begin
        entry_r[i].ok <= 1'b1;
        entry_r[i].residue <= residue_final[PHASE_W-1:0];
      end
    end
  end

  // Lookup at the pass-2 start; the head may be leaving in the same cycle
  entry_t head;
  entry_t second;

  assign head   = entry_r[rd_ptr_r];
  assign second = entry_r[rd_ptr_r+1'b1];

  always_comb begin
    o_sp_ok = 1'b0;
    o_sp_residue = '0;
    if ((count_r != '0) && (head.symbol == i_p2_tag.symbol)) begin
      o_sp_ok = head.ok && known_r;
      o_sp_residue = head.residue;
    end else if ((count_r > 1) && (second.symbol == i_p2_tag.symbol)) begin
      o_sp_ok = second.ok && known_r;
      o_sp_residue = second.residue;
    end
  end

  // Only the symbol number and bank of the tags are read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_sym_tag, i_p2_tag, walk_entry, walk_cfg, residue_final, head, second};

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_start |-> count_r != (PTR_W + 1)'(DEPTH) || i_sym_done);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_done |-> count_r != '0);
  a_walk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_left_r <= count_r);
`endif

endmodule
