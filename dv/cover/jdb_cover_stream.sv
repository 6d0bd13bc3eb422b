// Exclusion band edges against continuous pilots, from the pass-2 class stream of the map
module jdb_cover_stream #(
    parameter int INDEX_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active1,
    input logic [INDEX_W-1:0] i_index1,
    input logic i_active2,
    input logic i_listed_cp,
    input logic i_excluded
);

  logic [INDEX_W-1:0] index2_r;
  logic prev_valid_r;
  logic [INDEX_W-1:0] prev_index_r;
  logic prev_cp_r;
  logic prev_excluded_r;
  logic adjacent;

  always_ff @(posedge i_clk) begin
    index2_r <= i_index1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else if (i_active2) begin
      prev_valid_r <= 1'b1;
      prev_index_r <= index2_r;
      prev_cp_r <= i_listed_cp;
      prev_excluded_r <= i_excluded;
    end
  end

  assign adjacent = i_active2 && prev_valid_r && (index2_r == prev_index_r + 1'b1);

  // Pilot kept, its neighbour excluded
  c_cp_beside_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) adjacent &&
      ((prev_cp_r && !prev_excluded_r && i_excluded) || (prev_excluded_r && i_listed_cp && !i_excluded)));

  // Pilot excluded as the first or last subcarrier of a band
  c_cp_on_band_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) adjacent &&
      ((!prev_excluded_r && i_listed_cp && i_excluded) || (prev_cp_r && prev_excluded_r && !i_excluded)));

  logic unused_ok;
  assign unused_ok = i_active1;

endmodule

bind jdb_map_stream jdb_cover_stream #(
    .INDEX_W ($bits(beat1_r.index))
) u_cover_stream (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_active1   (active1),
    .i_index1    (beat1_r.index),
    .i_active2   (active2_r),
    .i_listed_cp (is_cp2_r),
    .i_excluded  (excluded2)
);
