// =============================================================================
// gsv_fe_pkg.sv : front-end controls and status
// =============================================================================

package gsv_fe_pkg;

  import gsv_pkg::*;

  typedef struct packed {
    logic       hold;        // freeze DC, GSOP and AGC loops
    logic       dc_en;
    logic       gsop_en;
    logic       agc_en;
    logic [3:0] gsop_shift;  // GSOP step 2^-k
    logic [3:0] agc_shift;   // AGC step 2^-k
  } fe_ctrl_t;

  typedef struct packed {
    logic               power_valid;  // pulse, once per block
    logic [POWER_W-1:0] power_x;      // pre-AGC mean power of the block
    logic [POWER_W-1:0] power_y;
    logic [15:0]        agc_gain_x;
    logic [15:0]        agc_gain_y;
    logic               adc_gap;      // pulse, beat with ADC valid low
  } fe_status_t;

endpackage
