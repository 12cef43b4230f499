// =============================================================================
// gsv_cdc_pkg.sv : dispersion compensator controls and status
// =============================================================================

package gsv_cdc_pkg;

  import gsv_pkg::*;

  localparam int SCAN_CAND   = 512;  // scan candidates after pooling
  localparam int SCAN_ADDR_W = 9;
  localparam int SCAN_W      = 32;   // scan metric word

  typedef struct packed {
    logic                     gen_start;    // pulse, generate one bank
    logic                     gen_bank;     // bank to write
    logic signed [DISP_W-1:0] gen_disp;     // ps/nm
    logic        [15:0]       gen_scale;
    logic                     scan_en;      // scan mode, output invalid
    logic        [7:0]        scan_blocks;  // blocks accumulated per scan
  } cdc_ctrl_t;

  typedef struct packed {
    logic                   gen_busy;
    logic                   gen_done;          // pulse
    logic                   scan_done;         // pulse
    logic [SCAN_ADDR_W-1:0] scan_peak;         // candidate index of the peak
    logic [SCAN_W-1:0]      scan_peak_metric;
  } cdc_status_t;

endpackage
