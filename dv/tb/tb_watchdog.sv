// =============================================================================
// tb_watchdog.sv : cycle limit for every testbench run
// =============================================================================

module tb_watchdog (
    input logic i_clk
);

  longint unsigned limit = 2_000_000;
  longint unsigned cycles = 0;

  initial begin
    if ($value$plusargs("WATCHDOG=%d", limit)) $display("watchdog: %0d cycles", limit);
  end

  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles >= limit) $fatal(1, "watchdog: %0d cycles exceeded", limit);
  end

endmodule
