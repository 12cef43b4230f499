// =============================================================================
// tb_cdc.sv : dispersion compensator against the NumPy overlap-save model
// =============================================================================

module tb_cdc;

  import gsv_pkg::*;
  import gsv_cdc_pkg::*;

  parameter int P = 16;

  localparam int FFT_T = NFFT / (4 * P);
  localparam int WATCHDOG_SLACK = 100;
  localparam int GEN_BUDGET = 8 * FFT_T;

  logic                          clk;
  logic                          hard_rst_n;
  logic                          rst_n;
  sb_t                           sb_in;
  smp_t        [        2*P-1:0] x_in;
  smp_t        [        2*P-1:0] y_in;
  param_bank_t                   bank;
  cdc_ctrl_t                     ctrl;
  cdc_status_t                   status;
  logic        [SCAN_ADDR_W-1:0] scan_raddr;
  logic        [     SCAN_W-1:0] scan_rdata;
  sb_t                           sb_out;
  smp_t        [        2*P-1:0] x_out;
  smp_t        [        2*P-1:0] y_out;

  gsv_cdc #(
      .P(P)
  ) u_dut (
      .i_clk       (clk),
      .i_hard_rst_n(hard_rst_n),
      .i_rst_n     (rst_n),
      .i_sb        (sb_in),
      .i_x         (x_in),
      .i_y         (y_in),
      .i_bank      (bank),
      .i_ctrl      (ctrl),
      .o_status    (status),
      .i_scan_raddr(scan_raddr),
      .o_scan_rdata(scan_rdata),
      .o_sb        (sb_out),
      .o_x         (x_out),
      .o_y         (y_out)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = !clk;

  // The run length is a plusarg, so that every run of one size shares a build
  int cycles;
  int cycle;

  initial if (!$value$plusargs("cycles=%d", cycles)) $fatal(1, "no +cycles");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycles + WATCHDOG_SLACK) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  string stim_name;
  string expect_name;
  string out_name;
  string scan_name;
  int    scan_file;
  int    scan_blocks;
  int    scan_read;
  int    stim_file;
  int    expect_file;
  int    out_file;
  int    checks;
  int    errors;
  int    gen_cycles;
  int    gen_latency;
  logic  gen_running;
  int    unknown_until;

  task automatic read_cycle();
    int fields[10];
    if ($fscanf(
            stim_file,
            "%d %d %d %d %d %d %d %d %d %d",
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9]
        ) != 10)
      $fatal(1, "short stimulus file at cycle %0d", cycle);
    rst_n            <= fields[0][0];
    sb_in.valid      <= fields[1][0];
    sb_in.blk_start  <= fields[2][0];
    sb_in.set        <= fields[3][0];
    ctrl.gen_start   <= fields[4][0];
    ctrl.gen_bank    <= fields[5][0];
    ctrl.gen_disp    <= DISP_W'(fields[6]);
    ctrl.gen_scale   <= 16'(fields[7]);
    ctrl.scan_en     <= fields[8][0];
    hard_rst_n       <= fields[9][0];
    ctrl.scan_blocks <= 8'(scan_blocks);
    for (int l = 0; l < 2 * P; l++) begin
      int re;
      int im;
      if ($fscanf(stim_file, "%d %d", re, im) != 2) $fatal(1, "short sample line");
      x_in[l].re <= SMP_W'(re);
      x_in[l].im <= SMP_W'(im);
    end
    for (int l = 0; l < 2 * P; l++) begin
      int re;
      int im;
      if ($fscanf(stim_file, "%d %d", re, im) != 2) $fatal(1, "short sample line");
      y_in[l].re <= SMP_W'(re);
      y_in[l].im <= SMP_W'(im);
    end
    if (cycle < unknown_until && !fields[1][0]) begin
      x_in <= 'x;
      y_in <= 'x;
    end
  endtask

  initial begin
    cycle       = 0;
    checks      = 0;
    errors      = 0;
    gen_cycles  = 0;
    gen_running = 1'b0;
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim file");
    if (!$value$plusargs("expect=%s", expect_name)) $fatal(1, "no +expect file");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out file");
    if (!$value$plusargs("scan=%s", scan_name)) scan_name = "";
    if (!$value$plusargs("scan_blocks=%d", scan_blocks)) scan_blocks = 1;
    if (!$value$plusargs("unknown_until=%d", unknown_until)) unknown_until = 0;
    if (!$value$plusargs("gen_latency=%d", gen_latency)) $fatal(1, "no +gen_latency");
    scan_file = (scan_name != "") ? $fopen(scan_name, "w") : 0;
    scan_read = -1;
    stim_file   = $fopen(stim_name, "r");
    expect_file = $fopen(expect_name, "r");
    out_file    = $fopen(out_name, "w");
    if (stim_file == 0 || expect_file == 0 || out_file == 0)
      $fatal(1, "cannot open the data files");

    bank             = '0;
    scan_raddr       = '0;
    ctrl             = '0;
    ctrl.scan_blocks = 8'(scan_blocks);
    rst_n            = 1'b0;
    hard_rst_n       = 1'b0;
    sb_in            = '0;
    x_in             = '0;
    y_in             = '0;

    for (int c = 0; c < cycles; c++) begin
      read_cycle();
      @(posedge clk);
    end

    $fclose(out_file);
    if (scan_file != 0) $fclose(scan_file);
    if (gen_running) begin
      $error("coefficient generation still running at the end");
      errors++;
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Sideband against the expected sequence, samples to the output file
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int valid;
    int blk_start;
    int set;
    if ($fscanf(expect_file, "%d %d %d", valid, blk_start, set) != 3) begin
      $error("short expected sideband file at cycle %0d", cycle);
      errors++;
    end else if (valid >= 0) begin
      checks++;
      if (sb_out.valid !== valid[0] || (valid[0] && (sb_out.blk_start !== blk_start[0]
                                                     || sb_out.set !== set[0]))) begin
        $error("cycle %0d: sideband %b%b%b, expected %0d%0d%0d", cycle, sb_out.valid,
               sb_out.blk_start, sb_out.set, valid, blk_start, set);
        errors++;
      end
    end
    $fwrite(out_file, "%0d %0d %0d", sb_out.valid, sb_out.blk_start, sb_out.set);
    for (int l = 0; l < 2 * P; l++) begin
      $fwrite(out_file, " %0d %0d", int'(x_out[l].re), int'(x_out[l].im));
    end
    for (int l = 0; l < 2 * P; l++) begin
      $fwrite(out_file, " %0d %0d", int'(y_out[l].re), int'(y_out[l].im));
    end
    $fwrite(out_file, "\n");
    if (sb_out.valid && $isunknown({x_out, y_out})) begin
      $error("cycle %0d: unknown samples in a valid beat", cycle);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan result and metric sweep over the read port
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && scan_file != 0) begin
      if (scan_read > 0) begin
        if ($isunknown(scan_rdata)) begin
          $error("cycle %0d: unknown scan metric", cycle);
          errors++;
        end
        $fwrite(scan_file, "metric %0d %0d\n", scan_read - 1, scan_rdata);
        checks++;
      end
      if (status.scan_done) begin
        $display("scan_done at cycle %0d", cycle);
        $fwrite(scan_file, "peak %0d %0d\n", status.scan_peak, status.scan_peak_metric);
        scan_read = 0;
      end else if (scan_read >= 0) begin
        scan_read = (scan_read == SCAN_CAND) ? -1 : scan_read + 1;
      end
      scan_raddr <= (scan_read >= 0 && scan_read < SCAN_CAND) ? SCAN_ADDR_W'(scan_read) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient generation time
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      gen_running = 1'b0;
    end else begin
      if (ctrl.gen_start) begin
        if (gen_running) begin
          $error("cycle %0d: start while generating", cycle);
          errors++;
        end
        gen_running = 1'b1;
        gen_cycles  = 0;
      end else if (gen_running) begin
        gen_cycles++;
        if (!status.gen_busy && !status.gen_done) begin
          $error("cycle %0d: busy dropped before done", cycle);
          errors++;
        end
        if (status.gen_done) begin
          gen_running = 1'b0;
          checks++;
          $display("coefficient bank written in %0d cycles", gen_cycles);
          if (gen_cycles > GEN_BUDGET) begin
            $error("bank took %0d cycles, budget %0d", gen_cycles, GEN_BUDGET);
            errors++;
          end
          if (gen_cycles != gen_latency) begin
            $error("cycle %0d: gen_done %0d cycles after gen_start, expected %0d", cycle,
                   gen_cycles, gen_latency);
            errors++;
          end
        end
      end
    end
  end

endmodule
