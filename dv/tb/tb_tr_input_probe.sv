// =============================================================================
// tb_tr_input_probe.sv : timing-recovery input and controls to files
// =============================================================================

module tb_tr_input_probe
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input sb_t                  i_sb,
    input smp_t       [2*P-1:0] i_x,
    input smp_t       [2*P-1:0] i_y,
    input tr_ctrl_t             i_ctrl,
    input tr_status_t           i_status
);

  int     beat_fd = 0;
  int     ctrl_fd = 0;
  longint cycle = 0;

  // One line per cycle out of reset, in the stimulus format of the unit
  // testbench, so that the unit can be run again on the input it saw here
  initial begin
    string folder;
    if ($test$plusargs("PROBE_STREAMS") && $value$plusargs("CASE=%s", folder)) begin
      beat_fd = $fopen({folder, "/probe_tr_in.hex"}, "w");
      ctrl_fd = $fopen({folder, "/probe_tr_ctrl.txt"}, "w");
      if (beat_fd == 0 || ctrl_fd == 0) $error("timing input probe not opened");
      else $fwrite(ctrl_fd, "cycle valid blk set freq_est loop_en hold freq_done locked delta\n");
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (beat_fd != 0 && i_rst_n === 1'b1) begin
      $fwrite(beat_fd, "%h\n", {i_sb.valid, i_sb.blk_start, i_sb.set, i_y, i_x});
      $fwrite(ctrl_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, i_sb.valid,
              i_sb.blk_start, i_sb.set, i_ctrl.freq_est, i_ctrl.loop_en, i_ctrl.hold,
              i_status.freq_done, i_status.locked, i_status.delta);
    end
  end

  final begin
    if (beat_fd != 0) $fclose(beat_fd);
    if (ctrl_fd != 0) $fclose(ctrl_fd);
  end

endmodule
