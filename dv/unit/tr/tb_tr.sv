// =============================================================================
// tb_tr.sv : timing recovery from sample files, output beats dumped
// =============================================================================

module tb_tr
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int BEAT_W = 3 + 4 * P * 2 * SMP_W;
  localparam int MAX_BEATS = (P >= 128) ? 16384 : 65536;

  logic clk = 0;
  always #1 clk = ~clk;

  logic                           rst_n;
  sb_t                            in_sb;
  smp_t        [    2*P-1:0]      in_x;
  smp_t        [    2*P-1:0]      in_y;
  param_bank_t                    bank;
  tr_ctrl_t                       ctrl;
  tr_status_t                     status;
  sb_t                            out_sb;
  logic        [COUNT_W-1:0]      out_count;
  smp_t        [  SLOTS-1:0][1:0] out_x;
  smp_t        [  SLOTS-1:0][1:0] out_y;

  gsv_tr #(
      .P(P)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sb    (in_sb),
      .i_x     (in_x),
      .i_y     (in_y),
      .i_bank  (bank),
      .i_ctrl  (ctrl),
      .o_status(status),
      .o_sb    (out_sb),
      .o_count (out_count),
      .o_x     (out_x),
      .o_y     (out_y)
  );

  logic [BEAT_W-1:0] stim[MAX_BEATS];

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int beats = 0;
  int freq_at = 200;
  int blocks = 4;
  int rst_at = -1;
  int rst_len = 8;
  int hold_at = -1;
  int hold_len = 0;
  int kp_shift = 6;
  int ki_shift = 12;
  int watchdog = 0;
  int dump_fd;
  int freq_done_seen = 0;
  int locked_cycles = 0;
  int since_reset = 0;
  int reset_cycles = 0;
  int freq_cycle = -1;
  int lock_cycle = -1;
  int idle_cycles = 0;
  int lock_armed = 0;
  int bursts = 0;
  int burst_pulses = 1;
  int gap = 0;
  int gap_step = 0;
  int settle = 0;
  int bursts_done = 0;
  int done_since_pulse = 0;
  logic [1:0] pulse_hist = '0;
  string stim_file;
  string dump_file;

  // ---------------------------------------------------------------------------
  // Watchdog and per-cycle checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  always @(posedge clk) begin
    pulse_hist <= {pulse_hist[0], ctrl.freq_est};
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
    if (!rst_n) reset_cycles <= reset_cycles + 1;
    else reset_cycles <= 0;
    if (rst_n && since_reset > 0) begin
      if (out_sb.valid) begin
        checks++;
        if (out_count < COUNT_W'(P - 1) || out_count > COUNT_W'(P + 1)) begin
          errors++;
          $error("output count %0d", out_count);
        end
      end
      if (out_sb.blk_start && !out_sb.valid) begin
        errors++;
        $error("blk_start on an idle beat");
      end
      if (status.elastic_err) begin
        errors++;
        $error("elastic error");
      end
      // The status shows a preload two cycles after its load, and a pulse
      // aborts a load in its own cycle, so preloads are counted per pulse from
      // two cycles after it
      if (pulse_hist[1]) begin
        if (done_since_pulse > 1) begin
          errors++;
          $error("%0d preloads after one pulse", done_since_pulse);
        end
        done_since_pulse = 0;
      end
      if (status.freq_done) begin
        freq_done_seen++;
        done_since_pulse++;
        $display("cycle %0d: frequency preload, delta %0d", cycle, int'(status.delta));
      end
      if (status.locked && locked_cycles == 0) $display("cycle %0d: locked", cycle);
      if (status.locked) locked_cycles++;
      if (freq_cycle >= 0 && lock_cycle < 0 && !in_sb.valid) idle_cycles++;
      // A lock counts once LOCKED has been seen low after the pulse
      if (!status.locked) lock_armed = 1;
      if (status.locked && lock_armed && freq_cycle >= 0 && lock_cycle < 0) begin
        lock_cycle = cycle;
        $display("timing lock %0d cycles after FREQ_EST, %0d symbols", lock_cycle - freq_cycle,
                 (lock_cycle - freq_cycle - idle_cycles) * P);
      end
    end
    if (!rst_n && reset_cycles > 0) begin
      checks++;
      if (out_sb.valid) begin
        errors++;
        $error("valid output during reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output dump, one line per valid beat
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_sb.valid) begin
      $fwrite(dump_fd, "%0d %0d %0d %0d %0d", cycle, out_sb.blk_start, out_sb.set, out_count,
              status.locked);
      for (int s = 0; s < int'(out_count); s++) begin
        for (int h = 0; h < 2; h++) begin
          $fwrite(dump_fd, " %0d %0d %0d %0d", int'(out_x[s][h].re), int'(out_x[s][h].im),
                  int'(out_y[s][h].re), int'(out_y[s][h].im));
        end
      end
      $fwrite(dump_fd, "\n");
    end
    if (rst_n && !out_sb.valid && since_reset > 0) $fwrite(dump_fd, "%0d idle\n", cycle);
    if (!rst_n) $fwrite(dump_fd, "%0d reset\n", cycle);
  end

  // ---------------------------------------------------------------------------
  // Stimulus and acquisition sequence
  // ---------------------------------------------------------------------------
  task automatic load_beat(int index);
    logic [BEAT_W-1:0] word;
    word            = stim[index];
    in_sb.valid     = word[BEAT_W-1];
    in_sb.blk_start = word[BEAT_W-2];
    in_sb.set       = word[BEAT_W-3];
    for (int i = 0; i < 2 * P; i++) begin
      in_x[i] = word[2*SMP_W*i+:2*SMP_W];
      in_y[i] = word[2*SMP_W*(2*P+i)+:2*SMP_W];
    end
  endtask

  task automatic pulse();
    ctrl.freq_est = 1'b1;
    freq_cycle    = cycle;
    lock_cycle    = -1;
    lock_armed    = 0;
    idle_cycles   = 0;
    @(negedge clk);
    ctrl.freq_est = 1'b0;
  endtask

  task automatic acquire();
    ctrl.loop_en = 1'b0;
    pulse();
  endtask

  // Burst of FREQ_EST pulses with LOOP_EN left as it is. A burst starts after
  // a lock, so the pulse before it has had exactly one preload.
  task automatic burst_pulse(int index);
    if (index == 0 && done_since_pulse != 1) begin
      errors++;
      $error("%0d preloads after the pulse before burst %0d", done_since_pulse, bursts_done);
    end
    pulse();
  endtask

  initial begin
    int freq_request;
    int next_pulse;
    int pulse_index;
    int burst_gap;
    if (!$value$plusargs("stim=%s", stim_file)) $fatal(1, "+stim missing");
    if (!$value$plusargs("dump=%s", dump_file)) $fatal(1, "+dump missing");
    if (!$value$plusargs("beats=%d", beats)) $fatal(1, "+beats missing");
    void'($value$plusargs("freq_at=%d", freq_at));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("rst_at=%d", rst_at));
    void'($value$plusargs("rst_len=%d", rst_len));
    void'($value$plusargs("hold_at=%d", hold_at));
    void'($value$plusargs("hold_len=%d", hold_len));
    void'($value$plusargs("kp=%d", kp_shift));
    void'($value$plusargs("ki=%d", ki_shift));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("burst_pulses=%d", burst_pulses));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("gap_step=%d", gap_step));
    void'($value$plusargs("settle=%d", settle));
    watchdog = beats + 200;
    $readmemh(stim_file, stim);
    dump_fd          = $fopen(dump_file, "w");

    bank             = '0;
    ctrl             = '0;
    ctrl.kp_shift    = 4'(kp_shift);
    ctrl.ki_shift    = 4'(ki_shift);
    ctrl.freq_blocks = 8'(blocks);
    ctrl.ted_gain    = 8'd64;
    in_sb            = '0;
    in_x             = '0;
    in_y             = '0;
    rst_n            = 1'b0;
    freq_request     = freq_at;
    // Loop closed from reset, with no frequency measurement
    if ($test$plusargs("loop_only")) begin
      ctrl.loop_en = 1'b1;
      freq_request = -1;
    end
    next_pulse  = -1;
    pulse_index = 0;
    burst_gap   = gap;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int b = 0; b < beats; b++) begin
      load_beat(b);
      if (b == rst_at) rst_n = 1'b0;
      if (rst_at >= 0 && b == rst_at + rst_len) begin
        rst_n        = 1'b1;
        ctrl.loop_en = 1'b0;
        freq_request = b + freq_at;
      end
      // Loss of signal: loops held, then opened and measured again
      if (b == hold_at) ctrl.hold = 1'b1;
      if (hold_at >= 0 && b == hold_at + hold_len) begin
        ctrl.hold    = 1'b0;
        ctrl.loop_en = 1'b0;
        freq_request = b + freq_at;
      end
      // Bursts start settle beats after each lock
      if (bursts_done < bursts && next_pulse < 0 && lock_cycle >= 0) next_pulse = b + settle;
      if (b == freq_request) begin
        acquire();
      end else if (b == next_pulse) begin
        burst_pulse(pulse_index);
        pulse_index++;
        next_pulse = b + burst_gap;
        if (pulse_index == burst_pulses) begin
          $display("burst %0d: %0d pulses %0d cycles apart, last at cycle %0d", bursts_done,
                   burst_pulses, burst_gap, freq_cycle);
          bursts_done++;
          pulse_index = 0;
          burst_gap += gap_step;
          next_pulse = -1;
        end
      end else begin
        @(negedge clk);
      end
      // Left open after the preload, the output keeps the phase of the jump
      if (status.freq_done && !$test$plusargs("open")) ctrl.loop_en = 1'b1;
    end
    in_sb = '0;
    repeat (80) @(negedge clk);

    if (bursts > 0) begin
      checks++;
      if (bursts_done != bursts || done_since_pulse != 1) begin
        errors++;
        $error("%0d of %0d bursts, %0d preloads after the last pulse", bursts_done, bursts,
               done_since_pulse);
      end
    end else begin
      checks++;
      if (freq_done_seen != ($test$plusargs(
              "loop_only"
          ) ? 0 : (rst_at >= 0 || hold_at >= 0) ? 2 : 1)) begin
        errors++;
        $error("frequency preload done %0d times", freq_done_seen);
      end
    end
    checks++;
    if (!status.locked && !$test$plusargs("nolock")) begin
      errors++;
      $error("not locked at the end");
    end
    $fclose(dump_fd);
    $display("locked for %0d cycles, final delta %0d", locked_cycles, int'(status.delta));
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
