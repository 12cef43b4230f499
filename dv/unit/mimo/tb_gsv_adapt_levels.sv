// =============================================================================
// tb_gsv_adapt_levels.sv : ring-level table dump
// =============================================================================

module tb_gsv_adapt_levels;

  import gsv_adapt_rom_pkg::*;

  // ---------------------------------------------------------------------------
  // Dump
  // ---------------------------------------------------------------------------
  string dir;
  int    out_fd;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    out_fd = $fopen({dir, "/levels.txt"}, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s/levels.txt", dir);

    for (int code = 0; code < LEVEL_ENTRIES; code++) begin
      $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", code, RING_LEVEL[code].inner2,
                RING_LEVEL[code].outer2, RING_LEVEL[code].thresh2, RING_LEVEL[code].rde_norm,
                RING_LEVEL[code].dd_norm, RING_LEVEL[code].cma_fast, DD_RADIUS[code][23:12],
                DD_RADIUS[code][11:0]);
    end
    $fclose(out_fd);
    $display("TEST PASSED: %0d entries dumped", LEVEL_ENTRIES);
    $finish;
  end

endmodule
