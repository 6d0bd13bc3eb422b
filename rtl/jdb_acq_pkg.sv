// Widths and types of the acquisition
package jdb_acq_pkg;
  import jdb_pkg::*;

  // Correlator sums, their scaled copies and squares
  localparam int ACQ_SUM_W = 26;
  localparam int ACQ_RED_W = 16;
  localparam int ACQ_SQ_W = 2 * ACQ_RED_W;
  localparam int ACQ_WIN_MAX = 1024;
  localparam int ACQ_SCALE_W = $clog2($clog2(ACQ_WIN_MAX) + 1);

  // Refine scores, one running maximum of each per segment
  localparam int PEAK_KINDS = 3;
  localparam int PEAK_BOUNDARY = 0;
  localparam int PEAK_NEWEST = 1;
  localparam int PEAK_COH = 2;

  typedef logic signed [ACQ_SQ_W:0] acq_score_t;

  // One sample of a score with the sums it came with
  typedef struct packed {
    acq_score_t score;
    sample_count_t count;
    logic signed [ACQ_SUM_W-1:0] p_re;
    logic signed [ACQ_SUM_W-1:0] p_im;
    logic [ACQ_SUM_W-1:0] energy;
    logic [ACQ_SCALE_W-1:0] scale;
  } acq_peak_t;

endpackage
