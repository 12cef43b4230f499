// =============================================================================
// tb_gsv_mon_taps.sv : tap analysis against the reference model
// =============================================================================

module tb_gsv_mon_taps;

  import gsv_pkg::*;
  import gsv_back_pkg::*;

  localparam int TAPS = 4 * MAX_TAPS;
  localparam int MAX_WAIT = 4000;
  localparam int MAX_SNAPSHOTS = 64;
  localparam int UPDATE_CYCLES = 16;

  logic clk = 0;
  always #2 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test and tap memory
  // ---------------------------------------------------------------------------
  logic                             rst_n;
  logic                             start;
  logic        [MON_TAP_ADDR_W-1:0] raddr;
  tap_t                             rdata;
  logic                             busy;
  logic                             done;
  logic                             valid;
  logic        [              15:0] dgd;
  logic signed [              15:0] residual;
  tap_t                             bank      [MAX_SNAPSHOTS][4][MAX_TAPS];
  int                               snapshots;
  int                               tick;
  int                               current;

  gsv_mon_taps u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .o_tap_raddr(raddr),
      .i_tap_rdata(rdata),
      .o_busy     (busy),
      .o_done     (done),
      .o_valid    (valid),
      .o_dgd      (dgd),
      .o_residual (residual)
  );

  // A moving case holds a new tap set every UPDATE_CYCLES from the start
  always_ff @(posedge clk) tick <= start ? 0 : tick + 1;

  always_comb begin
    current = tick / UPDATE_CYCLES;
    if (current > snapshots - 1) current = snapshots - 1;
  end

  always_ff @(posedge clk) begin
    if (raddr[4:0] < 5'(MAX_TAPS)) rdata <= bank[current][raddr[6:5]][raddr[4:0]];
    else rdata <= '0;
  end

  // ---------------------------------------------------------------------------
  // Cases from the model
  // ---------------------------------------------------------------------------
  string dir;
  int fd;
  int cases = 0;
  int errors = 0;
  int longest = 0;
  real worst_dgd = 0.0;
  real worst_residual = 0.0;
  int mixed_cycles = 0;

  // Results of the last finished run and of the run in progress, starting
  // from the reset values
  typedef struct {
    int valid;
    int dgd;
    int residual;
    int tol_dgd;
    int tol_residual;
  } result_t;

  result_t last = '{0, 0, 0, 0, 0};
  result_t running;

  // ---------------------------------------------------------------------------
  // Outputs against one run
  // ---------------------------------------------------------------------------
  function automatic bit from_run(input result_t want);
    int dgd_error;
    int residual_error;
    if (valid !== 1'(want.valid)) return 0;
    dgd_error = int'(dgd) - want.dgd;
    residual_error = int'(residual) - want.residual;
    if (dgd_error < 0) dgd_error = -dgd_error;
    if (residual_error < 0) residual_error = -residual_error;
    return dgd_error <= want.tol_dgd && residual_error <= want.tol_residual;
  endfunction

  // The valid flag, DGD and residual at the ports must come from one run in
  // every cycle, either the last finished one or the one in progress
  task automatic check_same_run(input string name);
    if (!from_run(last) && !from_run(running)) begin
      mixed_cycles++;
      errors++;
      if (mixed_cycles <= 10)
        $error(
            "%s: valid %0b, DGD %0d, residual %0d belong to no single run (last %0b %0d %0d)",
            name,
            valid,
            dgd,
            residual,
            last.valid,
            last.dgd,
            last.residual
        );
    end
  endtask

  task automatic run_case(input string name, input int want_dgd, input int want_residual,
                          input int tol_dgd, input int tol_residual, input int want_valid);
    int wait_cycles;
    running = '{
        want_valid,
        want_valid != 0 ? want_dgd : 0,
        want_valid != 0 ? want_residual : 0,
        want_valid != 0 ? tol_dgd : 0,
        want_valid != 0 ? tol_residual : 0
    };
    @(negedge clk);
    check_same_run(name);
    start = 1'b1;
    @(negedge clk);
    check_same_run(name);
    start = 1'b0;
    wait_cycles = 0;
    while (!done && wait_cycles < MAX_WAIT) begin
      @(negedge clk);
      check_same_run(name);
      wait_cycles++;
    end
    if (wait_cycles > longest) longest = wait_cycles;
    cases++;
    if (!done) begin
      errors++;
      $error("%s: no result", name);
    end else if (valid !== 1'(want_valid)) begin
      errors++;
      $error("%s: valid %0b, model %0d", name, valid, want_valid);
    end else if (want_valid != 0) begin
      int dgd_error;
      int residual_error;
      dgd_error = int'(dgd) - want_dgd;
      residual_error = int'(residual) - want_residual;
      if (dgd_error < 0) dgd_error = -dgd_error;
      if (residual_error < 0) residual_error = -residual_error;
      if (real'(dgd_error) > worst_dgd) worst_dgd = real'(dgd_error);
      if (real'(residual_error) > worst_residual) worst_residual = real'(residual_error);
      if (dgd_error > tol_dgd || residual_error > tol_residual) begin
        errors++;
        $error("%s: DGD %0d, model %0d (0.01 ps); residual %0d, model %0d ps/nm", name, dgd,
               want_dgd, residual, want_residual);
      end
    end
    last = running;
  endtask

  initial begin
    string name;
    int want_dgd;
    int want_residual;
    int tol_dgd;
    int tol_residual;
    int want_valid;
    int count;
    int re;
    int im;
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "+DIR missing");
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "no cases file in %s", dir);
    rst_n = 1'b0;
    start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while ($fscanf(
        fd,
        "%s %d %d %d %d %d %d\n",
        name,
        want_dgd,
        want_residual,
        tol_dgd,
        tol_residual,
        want_valid,
        count
    ) == 7) begin
      if (count < 1 || count > MAX_SNAPSHOTS) $fatal(1, "%s: %0d tap sets", name, count);
      snapshots = count;
      for (int k = 0; k < count; k++) begin
        for (int f = 0; f < 4; f++) begin
          for (int i = 0; i < MAX_TAPS; i++) begin
            if ($fscanf(fd, "%d %d\n", re, im) != 2) $fatal(1, "short tap list in %s", name);
            bank[k][f][i].re = TAP_W'(re);
            bank[k][f][i].im = TAP_W'(im);
          end
        end
      end
      run_case(name, want_dgd, want_residual, tol_dgd, tol_residual, want_valid);
    end
    $fclose(fd);
    $display("%0d cases, longest analysis %0d cycles, worst DGD error %0.2f ps,", cases, longest,
             worst_dgd / 100.0);
    $display("worst residual error %0.0f ps/nm, %0d cycles with results of two runs",
             worst_residual, mixed_cycles);
    if (errors == 0 && cases > 0) $display("TEST PASSED: %0d cases", cases);
    else $error("TEST FAILED: %0d errors in %0d cases", errors, cases);
    $finish;
  end

  initial begin
    repeat (2000 * MAX_WAIT) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
