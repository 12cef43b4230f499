// =============================================================================
// tb_mode_probe.sv : adaptation mode changes to a file
// =============================================================================

module tb_mode_probe
  import gsv_pkg::*;
(
    input logic        i_clk,
    input adapt_mode_e i_mode,
    input logic        i_reinit
);

  int          fd = 0;
  longint      cycle = 0;
  adapt_mode_e mode_r = ADAPT_OFF;

  // Written only with PROBE_STREAMS, on the cycle counter of the stream probes
  initial begin
    string folder;
    if ($test$plusargs("PROBE_STREAMS") && $value$plusargs("CASE=%s", folder)) begin
      fd = $fopen({folder, "/probe_mode.txt"}, "w");
      if (fd == 0) $error("mode probe file not opened");
    end
  end

  always @(posedge i_clk) begin
    cycle  <= cycle + 1;
    mode_r <= i_mode;
    if (fd != 0 && !$isunknown(i_mode) && (i_mode != mode_r || i_reinit === 1'b1))
      $fwrite(fd, "%0d %0d %0d\n", cycle, i_mode, i_reinit);
  end

  final if (fd != 0) $fclose(fd);

endmodule
