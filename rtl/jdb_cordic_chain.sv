// Registered CORDIC iterations in rotation or vectoring mode, two per stage
module jdb_cordic_chain
  import jdb_cordic_pkg::*;
#(
    parameter int XY_W = 24,
    parameter int Z_W = 24,
    parameter bit VECTORING = 1'b0,
    parameter int ITER = 16,
    localparam int STAGES = (ITER + 1) / 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [XY_W-1:0] i_x,
    input  logic signed [XY_W-1:0] i_y,
    input  logic signed [ Z_W-1:0] i_z,
    output logic                   o_valid,
    output logic signed [XY_W-1:0] o_x,
    output logic signed [XY_W-1:0] o_y,
    output logic signed [ Z_W-1:0] o_z
);

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  logic [STAGES:0] stage_valid;
  xy_t  [STAGES:0] stage_x;
  xy_t  [STAGES:0] stage_y;
  z_t   [STAGES:0] stage_z;

  assign stage_valid[0] = i_valid;
  assign stage_x[0] = i_x;
  assign stage_y[0] = i_y;
  assign stage_z[0] = i_z;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int FIRST = 2 * s;
    localparam int COUNT = (FIRST + 1 < ITER) ? 2 : 1;

    jdb_cordic_stage #(
        .XY_W       (XY_W),
        .Z_W        (Z_W),
        .VECTORING  (VECTORING),
        .FIRST      (FIRST),
        .COUNT      (COUNT),
        .ATAN_FIRST (Z_W'(atan_turns(FIRST, Z_W))),
        .ATAN_SECOND(Z_W'(atan_turns(FIRST + 1, Z_W)))
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[s]),
        .i_x    (stage_x[s]),
        .i_y    (stage_y[s]),
        .i_z    (stage_z[s]),
        .o_valid(stage_valid[s+1]),
        .o_x    (stage_x[s+1]),
        .o_y    (stage_y[s+1]),
        .o_z    (stage_z[s+1])
    );
  end

  assign o_valid = stage_valid[STAGES];
  assign o_x = stage_x[STAGES];
  assign o_y = stage_y[STAGES];
  assign o_z = stage_z[STAGES];

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##STAGES o_valid);

  a_no_extra_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, STAGES));
`endif

endmodule
