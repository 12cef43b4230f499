// =============================================================================
// tb_stream_probe.sv : valid beats of one inter-unit stream to a file
// =============================================================================

module tb_stream_probe #(
    parameter string NAME    = "stream",
    parameter int    COUNT_W = 5,
    parameter int    WIDTH   = 24
) (
    input logic               i_clk,
    input logic               i_valid,
    input logic [COUNT_W-1:0] i_count,
    input logic [  WIDTH-1:0] i_x,
    input logic [  WIDTH-1:0] i_y
);

  int     fd = 0;
  longint cycle = 0;

  // The probe stays closed unless PROBE_STREAMS is given, so that normal runs
  // write nothing.
  initial begin
    string folder;
    if ($test$plusargs("PROBE_STREAMS") && $value$plusargs("CASE=%s", folder)) begin
      fd = $fopen({folder, "/probe_", NAME, ".txt"}, "w");
      if (fd == 0) $error("%s: probe file not opened", NAME);
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (fd != 0 && i_valid === 1'b1) $fwrite(fd, "%0d %0d %h %h\n", cycle, i_count, i_x, i_y);
  end

  final if (fd != 0) $fclose(fd);

endmodule
