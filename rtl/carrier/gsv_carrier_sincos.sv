// =============================================================================
// gsv_carrier_sincos.sv : sine and cosine of a phase in turns
// =============================================================================

module gsv_carrier_sincos
  import gsv_carrier_pkg::SINCOS_LAT;
  import gsv_carrier_rom_pkg::*;
#(
    parameter int PHASE_W = 16
) (
    input  logic                      i_clk,
    /* verilator lint_off UNUSEDSIGNAL */  // bits below 1/2048 turn
    input  logic        [PHASE_W-1:0] i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [       13:0] o_cos,
    output logic signed [       13:0] o_sin
);

  // The outputs follow the phase by SINCOS_LAT cycles. They leave through the
  // quadrant negation without a register, so each user registers them at once.
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = SINCOS_LAT;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Phase rounded to 1/1024 turn
  // ---------------------------------------------------------------------------
  logic [10:0] phase_top;
  /* verilator lint_off UNUSEDSIGNAL */  // half step dropped after rounding
  logic [10:0] phase_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 9:0] index_r;

  assign phase_top   = i_phase[PHASE_W-1-:11];
  assign phase_round = phase_top + 11'd1;

  always_ff @(posedge i_clk) index_r <= phase_round[10:1];

  // ---------------------------------------------------------------------------
  // Quarter-wave table
  // ---------------------------------------------------------------------------
  // The table is read as two halves, because layout synthesis refuses a
  // constant array of more than 4,096 bits.
  localparam int HALF = ROM_ENTRIES / 2;
  localparam logic [25:0] ROM_LOW[HALF] = SINCOS_ROM[0:HALF-1];
  localparam logic [25:0] ROM_HIGH[HALF] = SINCOS_ROM[HALF:ROM_ENTRIES-1];

  logic        [25:0] entry_r;
  logic        [ 1:0] quadrant_r;
  logic signed [13:0] cos_base;
  logic signed [13:0] sin_base;

  always_ff @(posedge i_clk) begin
    entry_r    <= index_r[7] ? ROM_HIGH[index_r[6:0]] : ROM_LOW[index_r[6:0]];
    quadrant_r <= index_r[9:8];
  end

  assign cos_base = 14'(entry_r[25:13]);
  assign sin_base = 14'(entry_r[12:0]);

  // ---------------------------------------------------------------------------
  // Quadrant
  // ---------------------------------------------------------------------------
  always_comb begin
    case (quadrant_r)
      2'd0: begin
        o_cos = cos_base;
        o_sin = sin_base;
      end
      2'd1: begin
        o_cos = -sin_base;
        o_sin = cos_base;
      end
      2'd2: begin
        o_cos = -cos_base;
        o_sin = -sin_base;
      end
      default: begin
        o_cos = sin_base;
        o_sin = -cos_base;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Table entries are a quarter wave at 1.0 = 2^ROM_SCALE, so both outputs
  // stay within one, never both vanish, and carry the signs of their quadrant.
  // The first cycle is skipped, since the entry register starts from any value.
  logic table_known;

  assign table_known = !$isunknown({quadrant_r, entry_r});

  a_range :
  assert property (@(posedge i_clk) ##1 table_known |->
      o_cos <= 14'sd4096 && o_cos >= -14'sd4096 && o_sin <= 14'sd4096 && o_sin >= -14'sd4096);
  a_not_zero :
  assert property (@(posedge i_clk) ##1 table_known |-> o_cos != 14'sd0 || o_sin != 14'sd0);
  a_base_quadrant :
  assert property (@(posedge i_clk) ##1 table_known |-> cos_base > 14'sd0 && sin_base >= 14'sd0);
  a_quadrant_sign :
  assert property (@(posedge i_clk) ##1 table_known |->
      (quadrant_r == 2'd0 && o_cos > 14'sd0 && o_sin >= 14'sd0) ||
      (quadrant_r == 2'd1 && o_cos <= 14'sd0 && o_sin > 14'sd0) ||
      (quadrant_r == 2'd2 && o_cos < 14'sd0 && o_sin <= 14'sd0) ||
      (quadrant_r == 2'd3 && o_cos >= 14'sd0 && o_sin < 14'sd0));
  a_lookup :
  assert property (@(posedge i_clk) !$isunknown(
      index_r
  ) |=> entry_r == SINCOS_ROM[$past(
      index_r[7:0]
  )] && quadrant_r == $past(
      index_r[9:8]
  ));

endmodule
