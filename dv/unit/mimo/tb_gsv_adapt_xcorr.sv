// =============================================================================
// tb_gsv_adapt_xcorr.sv : output coupling check on given output beats
// =============================================================================

module tb_gsv_adapt_xcorr
  import gsv_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic               restart;
  logic [RATIO_W-1:0] ratio;
  logic               valid;
  sym_t [  SLOTS-1:0] out_x;
  sym_t [  SLOTS-1:0] out_y;
  logic               high;
  logic               window;

  gsv_adapt_xcorr #(
      .P(P)
  ) u_xcorr (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_restart(restart),
      .i_ratio  (ratio),
      .i_valid  (valid),
      .i_x      (out_x),
      .i_y      (out_y),
      .o_high   (high),
      .o_window (window)
  );

  // ---------------------------------------------------------------------------
  // Verdict log
  // ---------------------------------------------------------------------------
  int cycles = 0;
  int windows = 0;
  int log_fd;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n && window) begin
      $fwrite(log_fd, "window %0d %0d\n", cycles, high);
      windows <= windows + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus: one line per cycle, restart, ratio code, valid, then the slots
  // ---------------------------------------------------------------------------
  int stim_fd;

  function automatic int drive_line();
    int restart_in, ratio_in, valid_in;
    int xr, xi, yr, yi;
    if ($fscanf(stim_fd, "%d %d %d", restart_in, ratio_in, valid_in) != 3) return 0;
    restart = restart_in[0];
    ratio   = RATIO_W'(ratio_in);
    valid   = valid_in[0];
    for (int s = 0; s < SLOTS; s++) begin
      void'($fscanf(stim_fd, "%d %d %d %d", xr, xi, yr, yi));
      out_x[s].re = SYM_W'(xr);
      out_x[s].im = SYM_W'(xi);
      out_y[s].re = SYM_W'(yr);
      out_y[s].im = SYM_W'(yi);
    end
    return 1;
  endfunction

  initial begin
    string dir;
    int    more;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/mimo/xcorr";
    stim_fd = $fopen({dir, "/xcorr_stim.txt"}, "r");
    log_fd  = $fopen({dir, "/xcorr_log.txt"}, "w");
    if (stim_fd == 0 || log_fd == 0) $fatal(1, "cannot open files in %s", dir);

    restart = 1'b0;
    ratio   = RATIO_W'(64);
    valid   = 1'b0;
    out_x   = '0;
    out_y   = '0;
    rst_n   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    more  = 1;
    while (more != 0) begin
      @(negedge clk);
      more = drive_line();
    end
    restart = 1'b0;
    valid   = 1'b0;
    repeat (40) @(negedge clk);

    $fclose(log_fd);
    $display("xcorr run: %0d cycles, %0d windows", cycles, windows);
    // The verdicts are judged against the model by the runner.
    if (windows == 0) $error("no window was judged");
    else $display("TEST PASSED: %0d windows", windows);
    $finish;
  end

endmodule
