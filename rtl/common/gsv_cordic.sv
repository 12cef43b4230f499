// =============================================================================
// gsv_cordic.sv : pipelined vectoring CORDIC, angle in turns
// =============================================================================

module gsv_cordic
  import gsv_cordic_pkg::*;
#(
    parameter int IN_W    = 16,
    parameter int ANGLE_W = 16,
    parameter int MAG_W   = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [   IN_W-1:0] i_re,
    input  logic [   IN_W-1:0] i_im,
    output logic               o_valid,
    output logic [ANGLE_W-1:0] o_angle,
    output logic [  MAG_W-1:0] o_mag
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FRAC = (ANGLE_W - IN_W + 4 > 2) ? ANGLE_W - IN_W + 4 : 2;
  localparam int GUARD = 3;
  localparam int XY_W = IN_W + 2 + FRAC;
  localparam int Z_W = ANGLE_W + GUARD;
  localparam int ITER = ANGLE_W - 1;
  localparam int MAG_TOP = IN_W + 1 + FRAC;
  localparam int LATENCY = ITER + 2;

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic [Z_W-1:0]         z;
  } stage_t;

  function automatic logic [Z_W-1:0] atan_const(logic [4:0] index);
    /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point
    logic [32:0] full;
    /* verilator lint_on UNUSEDSIGNAL */
    full = {1'b0, ATAN_TURNS[index]} + (33'd1 << (31 - Z_W));
    return full[31-:Z_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipe
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Pre-rotation into the right half plane
  // ---------------------------------------------------------------------------
  stage_t stage_r[ITER+1];

  always_ff @(posedge i_clk) begin
    if ($signed(i_re) < 0) begin
      stage_r[0].x <= -(XY_W'($signed(i_re)) <<< FRAC);
      stage_r[0].y <= -(XY_W'($signed(i_im)) <<< FRAC);
      stage_r[0].z <= Z_W'(1) << (Z_W - 1);
    end else begin
      stage_r[0].x <= XY_W'($signed(i_re)) <<< FRAC;
      stage_r[0].y <= XY_W'($signed(i_im)) <<< FRAC;
      stage_r[0].z <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    localparam logic [Z_W-1:0] ATAN = atan_const(5'(i));
    always_ff @(posedge i_clk) begin
      if (!stage_r[i].y[XY_W-1]) begin
        stage_r[i+1].x <= stage_r[i].x + (stage_r[i].y >>> i);
        stage_r[i+1].y <= stage_r[i].y - (stage_r[i].x >>> i);
        stage_r[i+1].z <= stage_r[i].z + ATAN;
      end else begin
        stage_r[i+1].x <= stage_r[i].x - (stage_r[i].y >>> i);
        stage_r[i+1].y <= stage_r[i].y + (stage_r[i].x >>> i);
        stage_r[i+1].z <= stage_r[i].z - ATAN;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded angle, truncated magnitude
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // guard bits after rounding
  logic [Z_W-1:0] z_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_r;
  logic [MAG_W-1:0] mag_r;
  logic [XY_W-1:0] x_last;

  assign z_round = stage_r[ITER].z + (Z_W'(1) << (GUARD - 1));
  assign x_last  = stage_r[ITER].x;

  always_ff @(posedge i_clk) begin
    angle_r <= z_round[Z_W-1:GUARD];
  end

  if (MAG_W >= MAG_TOP) begin : g_mag_wide
    always_ff @(posedge i_clk) mag_r <= MAG_W'(x_last[MAG_TOP-1:0]);
  end else begin : g_mag_narrow
    always_ff @(posedge i_clk) mag_r <= x_last[MAG_TOP-1-:MAG_W];
  end

  assign o_angle = angle_r;
  assign o_mag   = mag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_mag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LATENCY-2] |-> !x_last[XY_W-1]);

endmodule
