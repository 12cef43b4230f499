// =============================================================================
// gsv_adapt_center.sv : tap energy profile and centroid test
// =============================================================================

module gsv_adapt_center
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    localparam int ENERGY_W = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  tap_set_t                i_taps,
    output logic                    o_late,
    output logic                    o_early,
    output logic     [ENERGY_W-1:0] o_energy
);

  localparam int CENTRE = (MAX_TAPS - 1) / 2;
  localparam int SQ_W = 2 * TAP_W;
  localparam int TAP_E_W = SQ_W + 3;  // eight squares
  localparam int SHIFT = 12;
  localparam int SCALED_W = TAP_E_W - SHIFT + 1;  // signed, non-negative
  localparam int MOMENT_W = SCALED_W + 5;

  // ---------------------------------------------------------------------------
  // Squares, eight per tap index
  // ---------------------------------------------------------------------------
  logic [MAX_TAPS-1:0][7:0][SQ_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MAX_TAPS; i++) begin
      for (int f = 0; f < 4; f++) begin
        square_r[i][2*f]   <= SQ_W'(i_taps[f][i].re * i_taps[f][i].re);
        square_r[i][2*f+1] <= SQ_W'(i_taps[f][i].im * i_taps[f][i].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Energy per tap index, scaled and weighted by distance from the centre
  // ---------------------------------------------------------------------------
  logic [MAX_TAPS-1:0][ TAP_E_W-1:0] tap_energy;
  logic [MAX_TAPS-1:0][SCALED_W-1:0] scaled_r;
  logic [MAX_TAPS-1:0][MOMENT_W-1:0] moment_r;

  for (genvar i = 0; i < MAX_TAPS; i++) begin : g_tap
    gsv_adder_tree #(
        .N    (8),
        .IN_W (SQ_W),
        .OUT_W(TAP_E_W)
    ) u_tree (
        .i_clk(i_clk),
        .i_in (square_r[i]),
        .o_sum(tap_energy[i])
    );

    always_ff @(posedge i_clk) begin
      scaled_r[i] <= SCALED_W'(tap_energy[i] >> SHIFT);
      moment_r[i] <= MOMENT_W'(signed'(i - CENTRE)) * MOMENT_W'(tap_energy[i] >> SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Centroid test without a divide
  // ---------------------------------------------------------------------------
  logic signed [ENERGY_W-1:0] total;
  logic signed [ENERGY_W-1:0] moment;
  logic                       late_r;
  logic                       early_r;
  logic        [ENERGY_W-1:0] total_r;

  gsv_adder_tree #(
      .N    (MAX_TAPS),
      .IN_W (SCALED_W),
      .OUT_W(ENERGY_W)
  ) u_total (
      .i_clk(i_clk),
      .i_in (scaled_r),
      .o_sum(total)
  );

  gsv_adder_tree #(
      .N    (MAX_TAPS),
      .IN_W (MOMENT_W),
      .OUT_W(ENERGY_W)
  ) u_moment (
      .i_clk(i_clk),
      .i_in (moment_r),
      .o_sum(moment)
  );

  always_ff @(posedge i_clk) begin
    late_r  <= moment > (total <<< 1);
    early_r <= moment < -(total <<< 1);
    total_r <= total;
  end

  assign o_late   = late_r;
  assign o_early  = early_r;
  assign o_energy = total_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Cycles since reset, for checks that need the pipeline flushed first
  localparam int FILL = 1 + $clog2(8) + 1 + $clog2(MAX_TAPS) + 1;
  logic [3:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else if (int'(fill_r) != FILL) fill_r <= fill_r + 1'b1;
  end

  a_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(fill_r) == FILL |-> !(late_r && early_r) && !total_r[ENERGY_W-1]);

endmodule
