// =============================================================================
// gsv_mimo_pkg.sv : MIMO filter and adaptation types
// =============================================================================

package gsv_mimo_pkg;

  import gsv_pkg::*;

  localparam int OFFSET_W = 4;  // window offset c, symbols, signed
  localparam int TAP_FRAC = 16;  // tap accumulator bits below the tap LSB

  // Error slots, one in every four symbols up to P = 16 and one in 16 above. More
  // slots per beat at P = 128 would widen the delay line and gradient fourfold and the
  // adaptation there is bound by its loop delay, not by the error count.
  function automatic int err_stride(int p);
    if (p > 16) return 16;
    return (p < 4) ? p : 4;
  endfunction

  function automatic int err_slots(int p);
    return p / err_stride(p);
  endfunction

  // Output power cross-covariance over lags of plus or minus XCORR_SPAN symbols, X taken
  // at XCORR_TAKES slots of every group of 16, 2^XCORR_SAMPLES_LOG samples per window,
  // high beyond 2^-XCORR_SHIFT
  localparam int XCORR_SPAN = 4;
  localparam int XCORR_TAKES = 4;
  localparam int XCORR_SAMPLES_LOG = 11;
  localparam int XCORR_SHIFT = 4;

  // hxx, hxy, hyx, hyy
  typedef tap_t [MAX_TAPS-1:0] tap_row_t;
  typedef tap_row_t [3:0] tap_set_t;

  localparam int FILT_XX = 0;
  localparam int FILT_XY = 1;
  localparam int FILT_YX = 2;
  localparam int FILT_YY = 3;

  typedef struct packed {
    adapt_mode_e mode;
    logic        hold;          // freeze taps
    logic [3:0]  cma_step;      // tap step 2^-(8 + k) per mode
    logic [3:0]  rde_step;
    logic [3:0]  dd_step;
    logic [1:0]  gear;          // larger step after a mode entry, 2^gear
    logic [7:0]  gear_updates;  // updates per gear
    logic [7:0]  acc_beats;     // beats per block update
    logic        center_en;
    logic        sing_en;
    logic [3:0]  sing_shift;    // singularity threshold 2^-k of tap energy
    logic        reinit;        // pulse, load centre-spike taps
    logic [4:0]  leak_shift;    // tap leakage 2^-k per update, 0 off
  } adapt_ctrl_t;

  typedef struct packed {
    logic                       update;        // pulse per tap update
    logic signed [OFFSET_W-1:0] offset;        // window offset c
    logic                       center_limit;  // c at its limit
    logic                       sing_event;    // pulse
    logic                       uneven;        // DD outputs over 3 dB apart at the last update
    logic [15:0]                error_power;   // normalized error power at the last update
  } adapt_status_t;

endpackage
