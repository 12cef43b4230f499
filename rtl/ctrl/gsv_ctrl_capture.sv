// =============================================================================
// gsv_ctrl_capture.sv : captured unit status for register reads
// =============================================================================

module gsv_ctrl_capture
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_back_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_latch,

    /* verilator lint_off UNUSEDSIGNAL */
    input fe_status_t  i_fe_status,
    input cdc_status_t i_cdc_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input mon_status_t i_mon_status,

    output logic        [    POWER_W-1:0] o_power_x,
    output logic        [    POWER_W-1:0] o_power_y,
    output logic        [SCAN_ADDR_W-1:0] o_scan_peak,
    output logic        [     SCAN_W-1:0] o_scan_metric,
    output mon_status_t                   o_mon
);

  logic                          capture_r;
  logic        [    POWER_W-1:0] power_x_r;
  logic        [    POWER_W-1:0] power_y_r;
  logic        [SCAN_ADDR_W-1:0] scan_peak_r;
  logic        [     SCAN_W-1:0] scan_metric_r;
  mon_status_t                   mon_r;

  // Counters are taken one cycle after the latch pulse, so the set is coherent
  // whether the monitors present live or latched counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r     <= 1'b0;
      power_x_r     <= '0;
      power_y_r     <= '0;
      scan_peak_r   <= '0;
      scan_metric_r <= '0;
      mon_r         <= '0;
    end else begin
      capture_r <= i_latch;
      if (i_fe_status.power_valid) begin
        power_x_r <= i_fe_status.power_x;
        power_y_r <= i_fe_status.power_y;
      end
      if (i_cdc_status.scan_done) begin
        scan_peak_r   <= i_cdc_status.scan_peak;
        scan_metric_r <= i_cdc_status.scan_peak_metric;
      end
      if (capture_r) begin
        mon_r <= i_mon_status;
      end
    end
  end

  assign o_power_x     = power_x_r;
  assign o_power_y     = power_y_r;
  assign o_scan_peak   = scan_peak_r;
  assign o_scan_metric = scan_metric_r;
  assign o_mon         = mon_r;

endmodule
