// =============================================================================
// gsv_fe_stage_pkg.sv : front-end internal beat record
// =============================================================================

package gsv_fe_stage_pkg;

  localparam int S1_W = 11;  // skew and DC output, two fraction bits
  localparam int OUT_W = 10;  // front-end output

  // Sideband and controls, sampled as the beat enters
  typedef struct packed {
    logic       valid;
    logic       blk_start;
    logic       set;
    logic       hold;
    logic       dc_en;
    logic       gsop_en;
    logic       agc_en;
    logic [3:0] gsop_shift;
    logic [3:0] agc_shift;
  } fe_beat_t;

endpackage
