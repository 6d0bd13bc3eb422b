// Pilot LFSR steps shared by the map's stream and expander
package jdb_map_lfsr_pkg;
  import jdb_pkg::*;

  localparam int LFSR_W = PILOT_LFSR_W;
  localparam int JUMP = 8;

  // Mask of the programmed length, lengths above 16 act as 16
  function automatic logic [LFSR_W-1:0] length_mask(input logic [PILOT_LFSR_LEN_W-1:0] length);
    logic [LFSR_W-1:0] mask;
    for (int i = 0; i < LFSR_W; i++) begin
      mask[i] = (PILOT_LFSR_LEN_W'(i) < length);
    end
    return mask;
  endfunction

  function automatic logic [LFSR_W-1:0] step(
      input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] poly, input logic [LFSR_W-1:0] mask);
    logic feedback;
    feedback = ^(state & poly & mask);
    return {state[LFSR_W-2:0], feedback} & mask;
  endfunction

  // Reference bit: bit L-1 of the state, 0 for a zero length
  function automatic logic ref_bit(input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] mask);
    logic [LFSR_W-1:0] top;
    top = mask & ~(mask >> 1);
    return |(state & top);
  endfunction

endpackage
