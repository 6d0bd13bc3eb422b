// Output scaling of the 16-bit front-end filters
package jdb_sample_pkg;

  localparam int SAMPLE_W = 16;
  localparam int SCALE_IN_W = 32;
  localparam logic signed [SAMPLE_W-1:0] SAT_HI = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAT_LO = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Drops the guard bits of an accumulator that already holds its rounding constant,
  // then clamps to the sample range
  function automatic logic signed [SAMPLE_W-1:0] scale_sample(
      input logic signed [SCALE_IN_W-1:0] value, input int guard);
    logic signed [SCALE_IN_W-1:0] shifted;
    shifted = value >>> guard;
    if (shifted > SCALE_IN_W'(SAT_HI)) begin
      return SAT_HI;
    end else if (shifted < SCALE_IN_W'(SAT_LO)) begin
      return SAT_LO;
    end else begin
      return SAMPLE_W'(shifted);
    end
  endfunction

endpackage
