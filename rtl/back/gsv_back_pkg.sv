// =============================================================================
// gsv_back_pkg.sv : frame sync, demapper, output and monitor types
// =============================================================================

package gsv_back_pkg;

  import gsv_pkg::*;

  typedef enum logic [1:0] {
    KIND_NONE   = 2'd0,
    KIND_HEADER = 2'd1,
    KIND_PILOT  = 2'd2,
    KIND_DATA   = 2'd3
  } slot_kind_e;

  localparam int SNAP_ADDR_W = 14;  // 16,384 words
  localparam int INV_VAR_W   = 16;

  // Blind noise window: symbols per polarization, slots per group (two of each
  // sampled), width of a beat's sum
  localparam int MON_BLIND_SPAN  = 4096;
  localparam int MON_BLIND_GROUP = 16;
  localparam int MON_BLIND_SUM_W = 32;

  function automatic int mon_blind_terms(int p);
    return 4 * ((p >= MON_BLIND_GROUP) ? p / MON_BLIND_GROUP : 1);
  endfunction

  // MIMO tap read address, filter above tap index
  localparam int MON_TAP_ADDR_W  = 7;

  typedef struct packed {
    logic       en;
    logic [6:0] hdr_thresh;   // correlation peak threshold
    logic [3:0] miss_max;     // missed headers before lock is dropped
    logic       repair_en;
  } fs_ctrl_t;

  typedef struct packed {
    logic       locked;
    logic       swap;         // outputs swapped
    logic [1:0] quadrant_x;
    logic [1:0] quadrant_y;
    logic       hdr_found;    // pulse
    logic       slip;         // pulse, slip repaired
    logic       hdr_lost;     // pulse, lock dropped
  } fs_status_t;

  typedef struct packed {
    logic       en;           // write beats to the FIFO
    logic [3:0] fifo_depth;   // beats
  } out_ctrl_t;

  typedef struct packed {
    logic       latch;        // pulse, latch all counters together
    logic       snap_arm;     // pulse
    logic       snap_point;   // 0: MIMO output, 1: CPE output
    logic [7:0] snap_decim;   // beats skipped between captures
  } mon_ctrl_t;

  typedef struct packed {
    logic [31:0] ber_errors;
    logic [31:0] ber_bits;
    logic [31:0] evm_sum;
    logic [31:0] evm_count;
    logic [15:0] noise_var;
    logic [15:0] inv_var;
    logic [15:0] slips;           // repaired
    logic [15:0] sing;
    logic [15:0] hdr_loss;
    logic [31:0] drops;
    logic [15:0] steps;           // CPE steps flagged
    logic [15:0] slip_detect;
    logic [15:0] slip_unrepaired;
    logic signed [31:0] freq_khz;  // frequency offset
    logic signed [15:0] snr;       // Es / N0, 1/256 dB
    logic        [15:0] dgd;       // 0.01 ps
    logic signed [15:0] residual;  // residual dispersion, ps/nm
    logic signed [31:0] disp;      // programmed plus residual, ps/nm
    logic               taps_valid;
    logic        snap_busy;
    logic        snap_done;   // pulse
  } mon_status_t;

endpackage
