// =============================================================================
// gsv_pkg.sv : shared widths, stream types and parameter sets
// =============================================================================

package gsv_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int ADC_W     = 8;   // ADC sample
  localparam int SMP_W     = 10;  // front end, dispersion compensator, MIMO input
  localparam int TAP_W     = 14;  // MIMO tap
  localparam int SYM_W     = 12;  // MIMO, rotator and CPE symbols
  localparam int LLR_W     = 6;   // soft bit
  localparam int LLR_SLOT_W = 40;  // one output slot, six LLRs padded to bytes
  localparam int NCO_W     = 32;  // NCO phase and frequency, turns
  localparam int DISP_W    = 18;  // dispersion, ps/nm
  localparam int SKEW_W    = 9;   // lane skew, 1/64 sample
  localparam int SEQ_W     = 9;   // beat sequence tag, one bit over the delay line
  localparam int RADIUS_W  = 12;  // ring radii and threshold
  localparam int RATIO_W   = 8;   // ring ratio, 6 fraction bits
  localparam int POWER_W   = 16;  // block power, front end
  localparam int LANES     = 4;   // XI, XQ, YI, YQ

  // ---------------------------------------------------------------------------
  // Block and transform sizes
  // ---------------------------------------------------------------------------
  localparam int NFFT      = 4096;
  localparam int NNEW      = 2048;
  localparam int MAX_TAPS  = 31;
  localparam int MIN_TAPS  = 7;
  localparam int MAX_WIN   = 64;
  localparam int MIN_WIN   = 8;
  localparam int SLACK_SYM = 4;   // MIMO window offset range, symbols
  localparam int DELAY_ROWS = 256;  // adaptation delay line depth, beats

  // ---------------------------------------------------------------------------
  // Superframe limits
  // ---------------------------------------------------------------------------
  localparam int HDR_LEN   = 64;
  localparam int MIN_PILOT_N = 32;
  localparam int MAX_PILOT_N = 256;
  localparam int MIN_FRAME_K = 8;
  localparam int MAX_FRAME_K = 64;

  // ---------------------------------------------------------------------------
  // Sample types
  // ---------------------------------------------------------------------------
  typedef logic signed [ADC_W-1:0] adc_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  // ---------------------------------------------------------------------------
  // Stream sideband, carried with every beat, valid or not
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;      // beat holds real samples
    logic blk_start;  // first beat of a block
    logic set;        // parameter-set tag
  } sb_t;

  // ---------------------------------------------------------------------------
  // Shadowed parameter set, one bank per tag value
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             qpsk;        // 1: QPSK, 0: ring 8QAM
    logic signed [DISP_W-1:0]         disp;        // ps/nm
    logic        [15:0]               cd_scale;    // phase per (ps/nm x bin^2)
    logic signed [LANES-1:0][SKEW_W-1:0] skew;     // per lane, 1/64 sample
    logic        [3:0]                dc_shift;    // DC time constant 2^-k
    logic        [POWER_W-1:0]        agc_target;  // power target per polarization
    logic        [4:0]                num_taps;    // odd, 7 to 31
    logic        [6:0]                cpe_win;     // stage 1 window, 8 to 64
    logic        [6:0]                cpe_win2;    // stage 2 window, 8 to 64
    logic                             cpe_joint;   // one phase for both polarizations
    logic        [3:0]                weight_in;   // stage 1 inner-ring weight
    logic        [3:0]                weight_out;  // stage 1 outer-ring weight
    logic        [RATIO_W-1:0]        ring_ratio;  // programmed outer to inner ratio
    logic        [RATIO_W-1:0]        ring_min;    // collapse threshold ratio
    logic        [8:0]                pilot_n;     // pilot interval, 32 to 256
    logic        [6:0]                frame_k;     // pilot intervals per superframe
    logic        [2:0]                llr_shift;   // LLR output scale
  } param_set_t;

  typedef param_set_t [1:0] param_bank_t;

  // ---------------------------------------------------------------------------
  // Acquisition sequencer and adaptation modes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SEQ_IDLE   = 4'd0,
    SEQ_SCAN   = 4'd1,
    SEQ_TIMING = 4'd2,
    SEQ_CMA    = 4'd3,
    SEQ_FREQ   = 4'd4,
    SEQ_PHASE  = 4'd5,
    SEQ_FRAME  = 4'd6,
    SEQ_DD     = 4'd7,
    SEQ_LOCKED = 4'd8,
    SEQ_LOS    = 4'd9
  } seq_state_e;

  typedef enum logic [1:0] {
    ADAPT_OFF = 2'd0,
    ADAPT_CMA = 2'd1,
    ADAPT_RDE = 2'd2,
    ADAPT_DD  = 2'd3
  } adapt_mode_e;

endpackage
