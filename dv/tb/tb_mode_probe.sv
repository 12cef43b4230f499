// =============================================================================
// tb_mode_probe.sv : adaptation mode changes to a file
// =============================================================================

module tb_mode_probe
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input adapt_ctrl_t i_ctrl
);

  int          fd = 0;
  longint      cycle = 0;
  adapt_mode_e mode;
  adapt_mode_e mode_r = ADAPT_OFF;
  adapt_ctrl_t settings;
  adapt_ctrl_t settings_r;
  logic        run_r = 1'b0;

  // Hold freezes the taps as ADAPT_OFF does, so it is written as that mode.
  assign mode = i_ctrl.hold ? ADAPT_OFF : i_ctrl.mode;

  // every field but the mode, hold and the reinit pulse
  always_comb begin
    settings        = i_ctrl;
    settings.mode   = ADAPT_OFF;
    settings.hold   = 1'b0;
    settings.reinit = 1'b0;
  end

  // Written only with PROBE_STREAMS, on the cycle counter of the stream probes
  initial begin
    string folder;
    if ($test$plusargs("PROBE_STREAMS") && $value$plusargs("CASE=%s", folder)) begin
      fd = $fopen({folder, "/probe_mode.txt"}, "w");
      if (fd == 0) $error("mode probe file not opened");
      else $fwrite(fd, "cycle mode reinit settings_changed\n");
    end
  end

  // The last field marks a change of the other settings outside reset, which the model does
  // not follow.
  always @(posedge i_clk) begin
    cycle      <= cycle + 1;
    mode_r     <= mode;
    settings_r <= settings;
    run_r      <= i_rst_n === 1'b1;
    if (fd != 0 && run_r && i_rst_n === 1'b1 && settings != settings_r)
      $fwrite(fd, "%0d %0d %0d 1\n", cycle, mode, i_ctrl.reinit);
    else if (fd != 0 && !$isunknown(mode) && (mode != mode_r || i_ctrl.reinit === 1'b1))
      $fwrite(fd, "%0d %0d %0d 0\n", cycle, mode, i_ctrl.reinit);
  end

  final if (fd != 0) $fclose(fd);

endmodule
