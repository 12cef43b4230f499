// =============================================================================
// gsv_carrier_sincos.sv : sine and cosine of a phase in turns
// =============================================================================

module gsv_carrier_sincos
  import gsv_carrier_rom_pkg::*;
#(
    parameter int PHASE_W = 16
) (
    /* verilator lint_off UNUSEDSIGNAL */  // bits below 1/2048 turn
    input  logic        [PHASE_W-1:0] i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [       13:0] o_cos,
    output logic signed [       13:0] o_sin
);

  // ---------------------------------------------------------------------------
  // Phase rounded to 1/1024 turn
  // ---------------------------------------------------------------------------
  logic [10:0] phase_top;
  /* verilator lint_off UNUSEDSIGNAL */  // half step dropped after rounding
  logic [10:0] phase_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 9:0] index;

  assign phase_top   = i_phase[PHASE_W-1-:11];
  assign phase_round = phase_top + 11'd1;
  assign index       = phase_round[10:1];

  // ---------------------------------------------------------------------------
  // Quarter-wave table and quadrant
  // ---------------------------------------------------------------------------
  logic        [25:0] entry;
  logic signed [13:0] cos_base;
  logic signed [13:0] sin_base;

  assign entry    = SINCOS_ROM[index[7:0]];
  assign cos_base = 14'(entry[25:13]);
  assign sin_base = 14'(entry[12:0]);

  always_comb begin
    case (index[9:8])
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

endmodule
