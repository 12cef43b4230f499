// =============================================================================
// tb_gsv_mon_est.sv : frequency and SNR estimates against the model
// =============================================================================

module tb_gsv_mon_est;

  import gsv_pkg::*;

  localparam int MAX_WAIT = 200;

  logic clk = 0;
  always #2 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                       rst_n;
  logic                       start;
  logic        [   NCO_W-1:0] freq;
  logic        [        23:0] noise;
  logic        [RADIUS_W-1:0] radius_in;
  logic        [RADIUS_W-1:0] radius_out;
  logic                       qpsk;
  logic                       busy;
  logic                       done;
  logic signed [        31:0] freq_khz;
  logic signed [        15:0] snr;

  gsv_mon_est u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_freq      (freq),
      .i_noise     (noise),
      .i_radius_in (radius_in),
      .i_radius_out(radius_out),
      .i_qpsk      (qpsk),
      .o_busy      (busy),
      .o_done      (done),
      .o_freq_khz  (freq_khz),
      .o_snr       (snr)
  );

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  string dir;
  int fd;
  int cases = 0;
  int errors = 0;
  int longest = 0;
  real worst_freq = 0.0;
  real worst_snr = 0.0;
  int mixed_cycles = 0;

  // Results of the last finished run and of the run in progress, starting
  // from the reset values
  typedef struct {
    real freq;
    real freq_tol;
    real snr;
    real snr_tol;
  } result_t;

  result_t last = '{0.0, 0.0, 0.0, 0.0};
  result_t running;

  // ---------------------------------------------------------------------------
  // Outputs against one run
  // ---------------------------------------------------------------------------
  function automatic bit from_run(input result_t want);
    real freq_error;
    real snr_error;
    freq_error = real'(freq_khz) - want.freq;
    snr_error  = real'(snr) - want.snr;
    if (freq_error < 0) freq_error = -freq_error;
    if (snr_error < 0) snr_error = -snr_error;
    return freq_error <= want.freq_tol && snr_error <= want.snr_tol;
  endfunction

  // Frequency and SNR at the ports must come from one run in every cycle,
  // either the last finished one or the one in progress
  task automatic check_same_run();
    if (!from_run(last) && !from_run(running)) begin
      mixed_cycles++;
      errors++;
      if (mixed_cycles <= 10)
        $error(
            "case %0d: %0d kHz and SNR %0d belong to no single run (last %0.1f, %0.1f)",
            cases + 1,
            freq_khz,
            snr,
            last.freq,
            last.snr
        );
    end
  endtask

  initial begin
    longint word;
    int noise_in;
    int radius_in_in;
    int radius_out_in;
    int qpsk_in;
    real want_freq;
    real freq_tol;
    real want_snr;
    real snr_tol;
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "+DIR missing");
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "no cases file in %s", dir);
    rst_n = 1'b0;
    start = 1'b0;
    freq = '0;
    noise = '0;
    radius_in = '0;
    radius_out = '0;
    qpsk = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %f %f %f %f\n",
        word,
        noise_in,
        radius_in_in,
        radius_out_in,
        qpsk_in,
        want_freq,
        freq_tol,
        want_snr,
        snr_tol
    ) == 9) begin
      int  wait_cycles;
      real freq_error;
      real snr_error;
      running = '{want_freq, freq_tol, want_snr, snr_tol};
      @(negedge clk);
      check_same_run();
      start = 1'b1;
      freq = NCO_W'(word);
      noise = 24'(noise_in);
      radius_in = RADIUS_W'(radius_in_in);
      radius_out = RADIUS_W'(radius_out_in);
      qpsk = 1'(qpsk_in);
      @(negedge clk);
      check_same_run();
      start = 1'b0;
      freq = 'x;
      noise = 'x;
      radius_in = 'x;
      radius_out = 'x;
      wait_cycles = 0;
      while (!done && wait_cycles < MAX_WAIT) begin
        @(negedge clk);
        check_same_run();
        wait_cycles++;
      end
      if (wait_cycles > longest) longest = wait_cycles;
      cases++;
      freq_error = real'(freq_khz) - want_freq;
      snr_error  = real'(snr) - want_snr;
      if (freq_error < 0) freq_error = -freq_error;
      if (snr_error < 0) snr_error = -snr_error;
      if (freq_error > worst_freq) worst_freq = freq_error;
      if (snr_error > worst_snr) worst_snr = snr_error;
      if (!done) begin
        errors++;
        $error("case %0d: no result", cases);
      end else if (freq_error > freq_tol || snr_error > snr_tol) begin
        errors++;
        $error("case %0d: %0d kHz, model %0.1f; SNR %0d, model %0.1f (1/256 dB)", cases, freq_khz,
               want_freq, snr, want_snr);
      end
      last = running;
    end
    $fclose(fd);
    $display("%0d cases, longest %0d cycles, worst errors %0.2f kHz and %0.2f / 256 dB", cases,
             longest, worst_freq, worst_snr);
    $display("%0d cycles with results of two runs", mixed_cycles);
    if (errors == 0 && cases > 0) $display("TEST PASSED: %0d cases", cases);
    else $error("TEST FAILED: %0d errors in %0d cases", errors, cases);
    $finish;
  end

  initial begin
    repeat (200 * MAX_WAIT) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
