// =============================================================================
// gsv_carrier_pkg.sv : frequency and phase estimator types
// =============================================================================

package gsv_carrier_pkg;

  import gsv_pkg::*;

  localparam int PHASE_W = 16;  // per-slot phase, turns

  // Pipeline depths shared by the units
  localparam int SINCOS_LAT = 2;  // phase to table value
  localparam int ROTATE_LAT = SINCOS_LAT + 4;  // phase and symbol to rotated symbol
  localparam int JOINT_LAT = ROTATE_LAT + 2;  // stage 1 sums through the joint option

  typedef struct packed {
    logic       en;
    logic       hold;    // freeze the NCO frequency
    logic       first;   // pulse, next update at gain 1
    logic [3:0] shift;   // tracking gain 2^-k
    logic [7:0] length;  // symbols per estimate / 16
  } foe_ctrl_t;

  // Differential lag of the frequency estimate, widened as the loop gears down
  typedef enum logic [1:0] {
    FOE_LAG_1 = 2'd0,
    FOE_LAG_4 = 2'd1,
    FOE_LAG_8 = 2'd2
  } foe_lag_e;

  localparam int FOE_LAG_MAX = 8;

  typedef struct packed {
    logic             update;  // pulse per estimate
    logic [NCO_W-1:0] freq;    // NCO frequency word
  } foe_status_t;

  typedef struct packed {
    logic       en;
    logic       hold;            // freeze the ring tracker
    logic       tracker_en;
    logic [7:0] recover_blocks;  // blocks above the minimum ratio to leave collapse
  } cpe_ctrl_t;

  typedef struct packed {
    logic                radii_valid;
    logic [RADIUS_W-1:0] radius_in;
    logic [RADIUS_W-1:0] radius_out;
    logic [RADIUS_W-1:0] thresh;
    logic                collapse;
  } cpe_status_t;

endpackage
