// Constants of the CORDIC rotator and vectoring blocks
package jdb_cordic_pkg;

  localparam real PI = 3.14159265358979323846;

  // Fraction bits kept below the data and angle LSBs
  function automatic int xy_guard(input int iterations);
    return $clog2(iterations) + 1;
  endfunction

  function automatic int angle_guard(input int iterations);
    return $clog2(iterations) + 2;
  endfunction

  // atan(2^-i) with a full turn of 2^width, rounded to nearest
  function automatic longint atan_turns(input int i, input int width);
    return longint'($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** width));
  endfunction

  // Inverse CORDIC gain after the given number of iterations, Q0.frac
  function automatic longint inverse_gain(input int iterations, input int frac);
    real gain;
    gain = 1.0;
    for (int i = 0; i < iterations; i++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    return longint'((2.0 ** frac) / gain);
  endfunction

endpackage
