// =============================================================================
// gsv_tr_pkg.sv : timing recovery controls and status
// =============================================================================

package gsv_tr_pkg;

  import gsv_pkg::*;

  localparam int DELTA_W = 24;  // loop frequency, fraction of a T/2 sample
  localparam int FREQ_ANGLE_W = 16;  // angles of the frequency measurement, turns
  localparam int JUMP_LAT = 30;  // cycles from the last measured block to the first jump step

  typedef struct packed {
    logic       hold;         // freeze the loop
    logic       loop_en;      // close the PI loop
    logic       freq_est;     // pulse, measure clock frequency and preload
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [7:0] freq_blocks;  // blocks in the frequency measurement
    logic [7:0] ted_gain;     // in-phase relative gain of the detector
  } tr_ctrl_t;

  typedef struct packed {
    logic                      freq_done;    // pulse, preload taken
    logic                      locked;
    logic signed [DELTA_W-1:0] delta;
    logic [7:0]                fill;         // elastic fill, samples
    logic                      elastic_err;  // pulse, fill out of range
  } tr_status_t;

endpackage
