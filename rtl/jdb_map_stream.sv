// Pass-2 subcarrier classes of the map: each issued index comes back three cycles later with
// its exclusion bit, its class and both pilot reference bits. Both LFSRs restart from
// their seeds at the symbol start and step once per subcarrier, a pointer walks the ascending
// CP list, and a counter modulo the spacing marks the scattered pilots. The counter takes its
// start at the first beat, because the pilot residue is worked out during the pass-2 set-up.
module jdb_map_stream
  import jdb_pkg::*;
  import jdb_map_lfsr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_p2_start,
    input frame_tag_t i_p2_tag,
    input p2_beat_t i_p2_issue,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_sp_ok,
    input logic [SP_POS_W-1:0] i_sp_residue,
    output logic o_cp_bank,
    output logic [CP_PTR_W-1:0] o_cp_ptr,
    input sc_index_t i_cp_index,
    output logic o_word_rd,
    output logic o_word_bank,
    output logic [MAP_ADDR_W-1:0] o_word_addr,
    input logic [1:0][MAP_WORD_W-1:0] i_word_data,
    output sc_info_t o_p2_info
);

  localparam int WORD_BITS = $clog2(MAP_WORD_W);
  localparam int SPACING_W = SP_POS_W;

  // Symbol set-up, latched at the start
  logic bank_r;
  logic [LFSR_W-1:0] cp_poly_r;
  logic [LFSR_W-1:0] cp_mask_r;
  logic [LFSR_W-1:0] sp_poly_r;
  logic [LFSR_W-1:0] sp_mask_r;
  logic [CP_PTR_W-1:0] cp_count_r;
  logic [SPACING_W-1:0] spacing_r;
  logic sp_on_r;
  sc_index_t plc_start_r;
  logic [IDX_W:0] plc_end_r;

  // Running state
  logic [LFSR_W-1:0] cp_state_r;
  logic [LFSR_W-1:0] sp_state_r;
  logic [CP_PTR_W-1:0] cp_ptr_r;
  sc_index_t cp_next_r;
  logic [SPACING_W-1:0] sp_count_r;

  bank_cfg_t start_cfg;
  logic [LFSR_W-1:0] start_cp_mask;
  logic [LFSR_W-1:0] start_sp_mask;
  logic first_beat;
  logic [SPACING_W-1:0] start_count;

  assign start_cfg = i_bank_cfg[i_p2_tag.cfg_bank];
  assign start_cp_mask = length_mask(start_cfg.cp_lfsr.length);
  assign start_sp_mask = length_mask(start_cfg.sp_lfsr.length);
  assign first_beat = i_p2_issue.valid && i_p2_issue.first;
  assign start_count = (i_sp_residue == '0) ? '0 : spacing_r - i_sp_residue;

  // Stage 1: class of the issued index
  p2_beat_t beat1_r;
  logic active1;
  logic cp_live;
  logic is_cp1;
  logic cp_advance;
  logic is_sp1;
  logic is_plc1;
  logic [SPACING_W-1:0] sp_count_inc;

  assign active1 = beat1_r.valid && !beat1_r.pad;
  assign cp_live = (cp_ptr_r < cp_count_r);
  assign is_cp1 = cp_live && (cp_next_r == beat1_r.index);
  assign cp_advance = active1 && cp_live && (cp_next_r <= beat1_r.index);
  assign is_sp1 = sp_on_r && (sp_count_r == '0);
  assign is_plc1 = (beat1_r.index >= plc_start_r) && ({1'b0, beat1_r.index} < plc_end_r);
  assign sp_count_inc = (sp_count_r + 1'b1 == spacing_r) ? '0 : sp_count_r + 1'b1;

  // CP list read: entry 0 at the start, then the entry after the pointer
  assign o_cp_bank = i_p2_start ? i_p2_tag.cfg_bank : bank_r;
  assign o_cp_ptr = i_p2_start ? '0 : cp_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= 1'b0;
    end else if (i_p2_start) begin
      bank_r <= i_p2_tag.cfg_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p2_start) begin
      cp_poly_r <= start_cfg.cp_lfsr.poly;
      cp_mask_r <= start_cp_mask;
      sp_poly_r <= start_cfg.sp_lfsr.poly;
      sp_mask_r <= start_sp_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r   <= '0;
      plc_start_r <= '0;
      plc_end_r   <= '0;
    end else if (i_p2_start) begin
      spacing_r   <= start_cfg.sp_spacing;
      plc_start_r <= start_cfg.plc_start;
      plc_end_r   <= (IDX_W + 1)'(start_cfg.plc_start) + (IDX_W + 1)'(start_cfg.plc_width);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_ptr_r   <= '0;
      cp_count_r <= '0;
    end else if (i_p2_start) begin
      cp_ptr_r   <= '0;
      cp_count_r <= start_cfg.cp_count;
    end else if (cp_advance) begin
      cp_ptr_r <= cp_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p2_start) begin
      cp_state_r <= start_cfg.cp_lfsr.seed & start_cp_mask;
      sp_state_r <= start_cfg.sp_lfsr.seed & start_sp_mask;
    end else if (active1) begin
      cp_state_r <= step(cp_state_r, cp_poly_r, cp_mask_r);
      sp_state_r <= step(sp_state_r, sp_poly_r, sp_mask_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_next_r <= '0;
    end else if (i_p2_start || cp_advance) begin
      cp_next_r <= i_cp_index;
    end
  end

  // Scattered-pilot counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_on_r <= 1'b0;
    end else if (i_p2_start) begin
      sp_on_r <= 1'b0;
    end else if (first_beat) begin
      sp_on_r <= i_sp_ok && (spacing_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_count_r <= '0;
    end else if (first_beat) begin
      sp_count_r <= start_count;
    end else if (active1) begin
      sp_count_r <= sp_count_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r <= '0;
    end else begin
      beat1_r <= i_p2_issue;
    end
  end

  // Exclusion word: read at the first index of every 32, registered in stage 1
  logic word_bank;
  logic [MAP_WORD_W-1:0] word_r;

  assign word_bank = i_p2_start ? i_p2_tag.cfg_bank : bank_r;
  assign o_word_rd = i_p2_issue.valid && !i_p2_issue.pad && (i_p2_issue.index[WORD_BITS-1:0] == '0);
  assign o_word_bank = word_bank;
  assign o_word_addr = i_p2_issue.index[IDX_W-1:WORD_BITS];

  always_ff @(posedge i_clk) begin
    if (active1 && (beat1_r.index[WORD_BITS-1:0] == '0)) begin
      word_r <= i_word_data[bank_r];
    end
  end

  // Stage 2: precedence and output
  logic active2_r;
  logic [WORD_BITS-1:0] bit2_r;
  logic is_cp2_r;
  logic is_sp2_r;
  logic is_plc2_r;
  logic cp_ref2_r;
  logic sp_ref2_r;
  logic excluded2;
  sc_info_t info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active2_r <= 1'b0;
    end else begin
      active2_r <= active1;
    end
  end

  always_ff @(posedge i_clk) begin
    bit2_r <= beat1_r.index[WORD_BITS-1:0];
    is_cp2_r <= is_cp1;
    is_sp2_r <= is_sp1;
    is_plc2_r <= is_plc1;
    cp_ref2_r <= ref_bit(cp_state_r, cp_mask_r);
    sp_ref2_r <= ref_bit(sp_state_r, sp_mask_r);
  end

  assign excluded2 = word_r[bit2_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_r <= '0;
    end else if (!active2_r) begin
      info_r <= '0;
    end else begin
      info_r.excluded <= excluded2;
      info_r.is_cp <= !excluded2 && is_cp2_r;
      info_r.is_plc <= !excluded2 && !is_cp2_r && is_plc2_r;
      info_r.is_sp <= !excluded2 && !is_cp2_r && !is_plc2_r && is_sp2_r;
      info_r.cp_ref <= cp_ref2_r;
      info_r.sp_ref <= sp_ref2_r;
    end
  end

  assign o_p2_info = info_r;

  // Only the bank and the beat positions are read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_p2_tag, start_cfg, i_p2_issue.last, i_p2_issue.bin, beat1_r.first,
                       beat1_r.last, beat1_r.bin};

`ifndef SYNTHESIS
  a_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active1 && !$past(i_p2_start) && $past(active1)
      |-> beat1_r.index == $past(beat1_r.index) + 1'b1);

  a_first_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_p2_start) && active1 |-> beat1_r.index == '0);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sp_on_r |-> sp_count_r < spacing_r);

  a_cp_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cp_ptr_r <= cp_count_r);
`endif

endmodule
