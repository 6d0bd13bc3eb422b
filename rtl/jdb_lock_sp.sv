// Scattered-pilot phase search over the pass-2 stream. Bin energy is summed per residue
// class of the subcarrier index modulo the pattern spacing in a small register file, and
// the running maximum of the sums gives the boosted class at the end of the symbol. Once
// the class of the next symbol has moved by the pattern shift, we step through the pattern
// to find the symbol's index and report it for the symbol that pass 2 holds at that time.
// The report is decided on the live pass-2 tag, because a pass-2 start in the same cycle
// would otherwise pair the index with the wrong symbol.
module jdb_lock_sp
  import jdb_pkg::*;
#(
    parameter int E_W = 24,
    parameter int CLASSES = 256,
    localparam int POS_W = SP_POS_W,
    localparam int SHIFT_W = POS_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_start,
    input sym_num_t i_symbol,
    input logic [POS_W-1:0] i_spacing,
    input logic [SHIFT_W-1:0] i_shift,
    input logic [POS_W-1:0] i_offset,
    input logic [POS_W-1:0] i_period,
    input logic i_valid,
    input logic i_first,
    input logic i_last,
    input logic i_include,
    input logic [E_W-1:0] i_energy,
    output logic o_valid,
    output logic [POS_W-1:0] o_phase
);

  localparam int CLASS_W = $clog2(CLASSES);
  localparam int ACC_W = E_W + IDX_W;

  typedef enum logic [1:0] {
    SP_COLLECT,
    SP_SEARCH,
    SP_REPORT,
    SP_FOUND
  } sp_state_e;

  // Pattern of the symbol in the stream
  sym_num_t symbol_r;
  logic [POS_W-1:0] spacing_r;
  logic [POS_W-1:0] shift_r;
  logic [POS_W-1:0] offset_r;
  logic [POS_W-1:0] period_r;

  // Residue classes
  logic [POS_W-1:0] residue_next_r;
  logic [POS_W-1:0] residue;
  logic [POS_W-1:0] residue_inc;
  logic [CLASSES-1:0] written_r;

  // Read, add and compare stages
  logic rd_valid_r;
  logic rd_last_r;
  logic [CLASS_W-1:0] rd_class_r;
  logic [E_W-1:0] rd_energy_r;
  logic add_valid_r;
  logic add_last_r;
  logic [CLASS_W-1:0] add_class_r;
  logic [E_W-1:0] add_energy_r;
  logic add_fresh_r;
  logic [ACC_W-1:0] rf_rdata;
  logic [ACC_W-1:0] add_base;
  logic [ACC_W-1:0] add_sum;
  logic wr1_valid_r;
  logic wr1_last_r;
  logic [CLASS_W-1:0] wr1_class_r;
  logic [ACC_W-1:0] wr1_sum_r;
  logic wr2_valid_r;
  logic [CLASS_W-1:0] wr2_class_r;
  logic [ACC_W-1:0] wr2_sum_r;
  logic end_r;
  logic have_best_r;
  logic [ACC_W-1:0] best_r;
  logic [CLASS_W-1:0] best_class_r;
  logic [ACC_W-1:0] rf_rdata_r;
  logic sum_drop;

  // Confirmation and pattern index
  sp_state_e state_r;
  logic have_prev_r;
  sym_num_t prev_symbol_r;
  logic [POS_W-1:0] expect_r;
  logic [POS_W-1:0] class_pos;
  logic [POS_W-1:0] expect_next;
  logic confirmed;
  sym_num_t found_symbol_r;
  sym_num_t found_next_r;
  logic [POS_W-1:0] target_r;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos_next;
  logic [POS_W-1:0] index_r;
  logic [POS_W-1:0] index_next;
  logic report;
  logic report_same;
  logic report_next;
  logic [POS_W-1:0] report_phase;
  logic [POS_W-1:0] phase_r;

  // Pattern and residue of each beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_r  <= '0;
      spacing_r <= '0;
      shift_r   <= '0;
      offset_r  <= '0;
      period_r  <= '0;
    end else if (i_start) begin
      symbol_r  <= i_symbol;
      spacing_r <= i_spacing;
      shift_r   <= POS_W'(i_shift);
      offset_r  <= i_offset;
      period_r  <= i_period;
    end
  end

  assign residue = i_first ? '0 : residue_next_r;
  assign residue_inc = residue + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residue_next_r <= '0;
    end else if (i_valid) begin
      residue_next_r <= (residue_inc >= spacing_r) ? '0 : residue_inc;
    end
  end

  // Class sums
  jdb_rf_1r1w #(
      .WIDTH(ACC_W),
      .DEPTH(CLASSES)
  ) u_sums (
      .i_clk  (i_clk),
      .i_we   (add_valid_r),
      .i_waddr(add_class_r),
      .i_wdata(add_sum),
      .i_re   (i_valid && i_include),
      .i_raddr(CLASS_W'(residue)),
      .i_drop (sum_drop),
      .o_rdata(rf_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_last_r <= 1'b0;
      add_valid_r <= 1'b0;
      add_last_r <= 1'b0;
      wr1_valid_r <= 1'b0;
      wr2_valid_r <= 1'b0;
      wr1_last_r <= 1'b0;
      end_r <= 1'b0;
    end else begin
      rd_valid_r <= i_valid && i_include;
      rd_last_r <= i_valid && i_last;
      add_valid_r <= rd_valid_r;
      add_last_r <= rd_last_r;
      wr1_valid_r <= add_valid_r;
      wr2_valid_r <= wr1_valid_r;
      wr1_last_r <= add_last_r;

      // The last sum reaches the maximum a cycle after it is written
      end_r <= wr1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_class_r <= CLASS_W'(residue);
    rd_energy_r <= i_energy;
    add_class_r <= rd_class_r;
    add_energy_r <= rd_energy_r;
    add_fresh_r <= written_r[rd_class_r];
    rf_rdata_r <= rf_rdata;
    wr1_class_r <= add_class_r;
    wr1_sum_r <= add_sum;
    wr2_class_r <= wr1_class_r;
    wr2_sum_r <= wr1_sum_r;
  end

  // The two newest sums are not yet in the register file
  always_comb begin
    if (wr1_valid_r && (wr1_class_r == add_class_r)) begin
      add_base = wr1_sum_r;
    end else if (wr2_valid_r && (wr2_class_r == add_class_r)) begin
      add_base = wr2_sum_r;
    end else if (add_fresh_r) begin
      add_base = rf_rdata_r;
    end else begin
      add_base = '0;
    end
  end

  assign add_sum = add_base + ACC_W'(add_energy_r);

  // A read of a class written one or two beats before is replaced by the bypass, and only
  // that read may meet the write of its word in the register file
  assign sum_drop = i_valid && i_include
                    && ((rd_valid_r && rd_class_r == CLASS_W'(residue))
                        || (add_valid_r && add_class_r == CLASS_W'(residue)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_start) begin
      written_r <= '0;
    end else if (add_valid_r) begin
      written_r[add_class_r] <= 1'b1;
    end
  end

  // Sums only grow, so the largest sum written is the largest final sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_best_r <= 1'b0;
    end else if (i_start) begin
      have_best_r <= 1'b0;
    end else if (wr1_valid_r && (!have_best_r || (wr1_sum_r > best_r))) begin
      have_best_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr1_valid_r && (!have_best_r || (wr1_sum_r > best_r))) begin
      best_r <= wr1_sum_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_class_r <= '0;
    end else if (wr1_valid_r && (!have_best_r || (wr1_sum_r > best_r))) begin
      best_class_r <= wr1_class_r;
    end
  end

  // Confirmation on the next symbol
  assign class_pos = POS_W'(best_class_r);
  assign confirmed = have_prev_r && (symbol_r == prev_symbol_r + 1'b1) && (class_pos == expect_r);
  assign expect_next = (class_pos + shift_r >= spacing_r) ? class_pos + shift_r - spacing_r
      : class_pos + shift_r;
  assign pos_next = (pos_r + shift_r >= spacing_r) ? pos_r + shift_r - spacing_r : pos_r + shift_r;
  assign index_next = (index_r + 1'b1 == period_r) ? '0 : index_r + 1'b1;

  // Report for the symbol in pass 2 now, or for the one after it
  assign report = i_enable && (state_r == SP_REPORT);
  assign report_same = (i_symbol == found_symbol_r);
  assign report_next = (i_symbol == found_next_r);
  assign report_phase = report_same ? index_r : index_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SP_COLLECT;
      have_prev_r <= 1'b0;
    end else begin
      if (!i_enable) begin
        state_r <= SP_COLLECT;
        have_prev_r <= 1'b0;
      end else begin
        case (state_r)
          SP_COLLECT: begin
            if (end_r) begin
              if (have_best_r && confirmed) begin
                state_r <= SP_SEARCH;
              end
              have_prev_r <= have_best_r && !confirmed;
            end
          end
          SP_SEARCH: begin
            if (pos_r == target_r) begin
              state_r <= SP_REPORT;
            end else if (index_r + 1'b1 >= period_r) begin
              state_r <= SP_COLLECT;
            end
          end
          SP_REPORT: state_r <= (report_same || report_next) ? SP_FOUND : SP_COLLECT;
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_symbol_r <= '0;
      expect_r <= '0;
      found_symbol_r <= '0;
      found_next_r <= '0;
      target_r <= '0;
    end else if (state_r == SP_COLLECT && end_r) begin
      prev_symbol_r <= symbol_r;
      expect_r <= expect_next;
      found_symbol_r <= symbol_r;
      found_next_r <= symbol_r + 1'b1;
      target_r <= class_pos;
    end
  end

  // Pattern walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r   <= '0;
      index_r <= '0;
    end else if (state_r == SP_COLLECT && end_r) begin
      pos_r   <= (offset_r >= spacing_r) ? offset_r - spacing_r : offset_r;
      index_r <= '0;
    end else if (state_r == SP_SEARCH) begin
      pos_r <= pos_next;
      if (pos_r != target_r) begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  // Reads as zero from reset until the first report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (o_valid) begin
      phase_r <= report_phase;
    end
  end

  assign o_valid = report && (report_same || report_next);
  assign o_phase = o_valid ? report_phase : phase_r;

`ifndef SYNTHESIS
  a_add_from_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_valid_r |-> $past(rd_valid_r));

  a_drop_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_drop |-> ##2 add_valid_r && ((wr1_valid_r && wr1_class_r == add_class_r)
                                       || (wr2_valid_r && wr2_class_r == add_class_r)));

  a_phase_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_phase < period_r);

  a_spacing_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_enable |-> spacing_r <= POS_W'(CLASSES) && spacing_r != '0);

  a_residue_in_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_enable |-> residue < spacing_r);

  a_shift_below_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_enable |-> shift_r < spacing_r);

  a_one_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);
`endif

endmodule
