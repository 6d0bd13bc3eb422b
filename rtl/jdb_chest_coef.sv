// Flop copy of the smoothing sets and the tap mux. At every pass-2 start the symbol's own
// bank is read from the map (117 reads) into the copy. The centre set and the left-edge
// sets are held as 17 taps around the estimated bin, and a right-edge set is the left set
// of the same distance read back to front. One copy serves both banks, because a pass
// only ever selects from the bank loaded at its own start, and its first beat comes after
// the load has finished.
module jdb_chest_coef
  import jdb_pkg::*;
  import jdb_chest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table load
    input  logic                   i_load,
    input  logic                   i_load_bank,
    output logic                   o_coef_rd_en,
    output logic                   o_coef_rd_bank,
    output logic  [MAP_ADDR_W-1:0] o_coef_rd_addr,
    input  coef_t                  i_coef_rd_data,
    output logic                   o_loading,

    // Tap selection, taps one cycle later
    input  logic                   i_sel_valid,
    input  logic                   i_sel_bank,
    input  set_kind_e              i_sel_kind,
    input  logic      [DIST_W-1:0] i_sel_distance,
    input  logic      [HALF_W-1:0] i_sel_half,
    output coef_t                  o_taps        [NUM_TAPS]
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int TAP_W = $clog2(NUM_TAPS);
  localparam coef_t ONE = coef_t'(1 << COEF_FRAC);

  // Copy, and the same regrouped by tap
  coef_t [NUM_SETS-1:0][NUM_TAPS-1:0] coef_r;
  coef_t [NUM_TAPS-1:0][NUM_SETS-1:0] column;

  // Load sequence
  logic loading_r;
  logic bank_r;
  logic [SET_W-1:0] set_r;
  logic [TAP_W-1:0] tap_r;
  logic last_tap;
  logic [COEF_RD_LATENCY-1:0] rd_valid_r;
  logic [COEF_RD_LATENCY-1:0][SET_W-1:0] rd_set_r;
  logic [COEF_RD_LATENCY-1:0][TAP_W-1:0] rd_tap_r;

  // Read sequence: set 0 is the centre, set 1 + d the left-edge set for distance d. An
  // edge set is stored from the segment edge, so tap t of set 1 + d is at entry t - 8 + d.
  assign last_tap = (tap_r == TAP_W'(NUM_TAPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
      bank_r <= 1'b0;
      set_r <= '0;
      tap_r <= '0;
    end else if (i_load) begin
      loading_r <= 1'b1;
      bank_r <= i_load_bank;
      set_r <= '0;
      tap_r <= '0;
    end else if (loading_r) begin
      if (last_tap) begin
        loading_r <= (set_r != SET_W'(NUM_SETS - 1));
        set_r <= set_r + 1'b1;
        tap_r <= TAP_W'(CENTRE_TAP) - TAP_W'(set_r);
      end else begin
        tap_r <= tap_r + 1'b1;
      end
    end
  end

  assign o_loading = loading_r;
  assign o_coef_rd_en = loading_r;
  assign o_coef_rd_bank = bank_r;
  assign o_coef_rd_addr = (set_r == '0) ? MAP_ADDR_W'(tap_r) :
      MAP_ADDR_W'(COEF_TABLE_EDGE_BASE - CENTRE_TAP)
      + MAP_ADDR_W'(COEF_TABLE_EDGE_STRIDE) * MAP_ADDR_W'(set_r - 1'b1)
      + MAP_ADDR_W'(tap_r) + MAP_ADDR_W'(set_r - 1'b1);

  // Capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[COEF_RD_LATENCY-2:0], loading_r};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_set_r[0] <= set_r;
    rd_tap_r[0] <= tap_r;
    for (int s = 1; s < COEF_RD_LATENCY; s++) begin
      rd_set_r[s] <= rd_set_r[s-1];
      rd_tap_r[s] <= rd_tap_r[s-1];
    end
  end

  // Decoded write, so that the copy stays plain flops
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int t = 0; t < NUM_TAPS; t++) begin
        if (rd_valid_r[COEF_RD_LATENCY-1] && (rd_set_r[COEF_RD_LATENCY-1] == SET_W'(s))
            && (rd_tap_r[COEF_RD_LATENCY-1] == TAP_W'(t))) begin
          coef_r[s][t] <= i_coef_rd_data;
        end
      end
    end
  end

  // Regrouped by tap, so that each tap reads from its own column of sets
  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        column[t][s] = coef_r[s][t];
      end
    end
  end

  // Tap mux. Taps outside the set's reach are forced to zero, which also hides the
  // left-set flops that the load never writes.
  always_ff @(posedge i_clk) begin
    if (i_sel_valid) begin
      for (int t = 0; t < NUM_TAPS; t++) begin
        o_taps[t] <= tap_value(t - CENTRE_TAP);
      end
    end
  end

  function automatic coef_t tap_value(input int offset);
    int half;
    int distance;
    half = int'(i_sel_half);
    distance = int'(i_sel_distance);
    case (i_sel_kind)
      SET_CENTRE: begin
        if (offset >= -half && offset <= half) begin
          return column[offset+CENTRE_TAP][0];
        end
      end
      SET_LEFT: begin
        if (offset >= -distance && offset <= half) begin
          return column[offset+CENTRE_TAP][distance+1];
        end
      end
      SET_RIGHT: begin
        if (offset <= distance && offset >= -half) begin
          return column[CENTRE_TAP-offset][distance+1];
        end
      end
      SET_BYPASS: begin
        if (offset == 0) begin
          return ONE;
        end
      end
      default: begin
      end
    endcase
    return '0;
  endfunction

`ifndef SYNTHESIS
  a_no_load_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !loading_r);
  a_sel_loaded_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sel_valid |-> i_sel_bank == bank_r);
  a_half_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sel_valid |-> i_sel_half <= HALF_W'(EST_HALF_MAX));
  a_edge_dist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sel_valid && (i_sel_kind == SET_LEFT || i_sel_kind == SET_RIGHT)
    |-> i_sel_distance < DIST_W'(EST_HALF_MAX));
`endif

endmodule
