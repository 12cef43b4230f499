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
    logic                      det_valid;    // pulse, a detector output over a full window
    logic                      det_set;      // set tag of the oldest beat in that window
  } tr_status_t;

  // ---------------------------------------------------------------------------
  // Block-floating normalization
  // ---------------------------------------------------------------------------
  localparam int NORM_IN_W = 64;  // widest value a shift is taken of

  typedef logic [NORM_IN_W-1:0] norm_spread_t;

  // Bits where a value differs from the bit below it. The value is passed
  // sign-extended, so no bit above its own width is set.
  function automatic norm_spread_t norm_spread(logic signed [NORM_IN_W-1:0] value);
    return value ^ (value << 1);
  endfunction

  // Right shift that brings every value of the OR-ed spreads into out_w bits
  function automatic int norm_shift(norm_spread_t spread, int out_w);
    int top;
    top = 0;
    for (int b = 0; b < NORM_IN_W; b++) if (spread[b]) top = b;
    return (top > out_w - 1) ? top - (out_w - 1) : 0;
  endfunction

endpackage
