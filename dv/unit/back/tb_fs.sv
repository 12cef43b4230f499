// =============================================================================
// tb_fs.sv : frame sync testbench, output dumped for the NumPy check
// =============================================================================

module tb_fs
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int MAX_CYCLES = 50000;

  logic                           clk = 1'b0;
  logic                           rst_n;
  sb_t                            sb;
  logic        [COUNT_W-1:0]      count;
  sym_t        [  SLOTS-1:0]      x;
  sym_t        [  SLOTS-1:0]      y;
  param_bank_t                    bank;
  fs_ctrl_t                       ctrl;
  fs_status_t                     status;
  sb_t                            out_sb;
  logic        [COUNT_W-1:0]      out_count;
  sym_t        [  SLOTS-1:0]      out_x;
  sym_t        [  SLOTS-1:0]      out_y;
  slot_kind_e  [  SLOTS-1:0]      out_kind;
  logic        [  SLOTS-1:0][1:0] out_ref_x;
  logic        [  SLOTS-1:0][1:0] out_ref_y;
  logic        [  SLOTS-1:0]      out_sf_last;
  logic        [  SLOTS-1:0][1:0] step_x;
  logic        [  SLOTS-1:0][1:0] step_y;
  logic                           step_event;
  logic                           slip_detect;
  logic                           slip_repair;
  logic                           slip_unrepaired;

  always #5 clk = ~clk;

  gsv_fs #(
      .P(P)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sb             (sb),
      .i_count          (count),
      .i_x              (x),
      .i_y              (y),
      .i_step_x         (step_x),
      .i_step_y         (step_y),
      .i_bank           (bank),
      .i_ctrl           (ctrl),
      .o_status         (status),
      .o_sb             (out_sb),
      .o_count          (out_count),
      .o_x              (out_x),
      .o_y              (out_y),
      .o_kind           (out_kind),
      .o_ref_x          (out_ref_x),
      .o_ref_y          (out_ref_y),
      .o_sf_last        (out_sf_last),
      .o_step_event     (step_event),
      .o_slip_detect    (slip_detect),
      .o_slip_repair    (slip_repair),
      .o_slip_unrepaired(slip_unrepaired)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Output dump and local checks
  // ---------------------------------------------------------------------------
  string dir;
  int    stim_fd;
  int    out_fd;
  int    checks = 0;
  int    errors = 0;
  bit    ever_locked = 1'b0;
  int    slips = 0;
  int    found = 0;
  int    lost = 0;
  int    steps = 0;
  int    unmatched = 0;
  int    pair_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      slips += int'(status.slip);
      found += int'(status.hdr_found);
      lost += int'(status.hdr_lost);
      steps += int'(step_event);
      unmatched += int'(slip_unrepaired);
      pair_errors += int'(slip_detect);
      if (slip_repair != status.slip) begin
        $error("slip event and slip status differ");
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_sb.valid) begin
      $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d", status.locked, status.hdr_found,
              status.hdr_lost, status.slip, status.swap, status.quadrant_x, status.quadrant_y,
              out_count);
      for (int s = 0; s < SLOTS; s++) begin
        $fwrite(out_fd, " %0d %0d %0d %0d %0d %0d %0d %0d", out_kind[s], out_ref_x[s],
                out_ref_y[s], out_sf_last[s], int'(out_x[s].re), int'(out_x[s].im),
                int'(out_y[s].re), int'(out_y[s].im));
        if (COUNT_W'(s) >= out_count && out_kind[s] != KIND_NONE) begin
          $error("slot %0d above the count is labelled", s);
          errors++;
        end
        if (!ever_locked && out_kind[s] != KIND_NONE) begin
          $error("slot %0d labelled before any lock", s);
          errors++;
        end
        checks++;
      end
      $fwrite(out_fd, "\n");
    end
    if (status.locked) ever_locked <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int pilot_n, frame_k, qpsk, miss_max, beats, v, cnt, repair_en, reset_beat;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    out_fd  = $fopen({dir, "/out.txt"}, "w");
    if (stim_fd == 0 || out_fd == 0) $fatal(1, "cannot open files in %s", dir);
    if ($fscanf(
            stim_fd,
            "%d %d %d %d %d %d %d",
            pilot_n,
            frame_k,
            qpsk,
            miss_max,
            beats,
            repair_en,
            reset_beat
        ) != 7)
      $fatal(1, "bad stimulus header");

    rst_n  = 1'b0;
    sb     = '0;
    count  = '0;
    x      = '0;
    y      = '0;
    step_x = '0;
    step_y = '0;
    bank   = '0;
    for (int b = 0; b < 2; b++) begin
      bank[b].pilot_n = 9'(pilot_n);
      bank[b].frame_k = 7'(frame_k);
      bank[b].qpsk    = qpsk[0];
    end
    ctrl            = '0;
    ctrl.en         = 1'b1;
    ctrl.hdr_thresh = 7'd40;
    ctrl.miss_max   = 4'(miss_max);
    ctrl.repair_en  = repair_en[0];
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int b = 0; b < beats; b++) begin
      @(posedge clk);
      // Reset in mid-traffic, the stream carries on
      if (reset_beat >= 0 && b == reset_beat) begin
        rst_n <= 1'b0;
      end else if (reset_beat >= 0 && b == reset_beat + 3) begin
        rst_n <= 1'b1;
        $fwrite(out_fd, "R %0d\n", reset_beat);
      end
      void'($fscanf(stim_fd, "%d %d", v, cnt));
      sb.valid <= v[0];
      count    <= COUNT_W'(cnt);
      for (int s = 0; s < SLOTS; s++) begin
        int xr, xi, yr, yi, sx, sy;
        void'($fscanf(stim_fd, "%d %d %d %d %d %d", xr, xi, yr, yi, sx, sy));
        step_x[s] <= 2'(sx);
        step_y[s] <= 2'(sy);
        x[s].re   <= SYM_W'(xr);
        x[s].im   <= SYM_W'(xi);
        y[s].re   <= SYM_W'(yr);
        y[s].im   <= SYM_W'(yi);
      end
    end
    @(posedge clk);
    sb.valid <= 1'b0;
    repeat (u_dut.LATENCY + 8) @(posedge clk);
    $fwrite(out_fd, "C %0d %0d %0d %0d %0d %0d\n", slips, found, lost, steps, unmatched,
            pair_errors);
    $fclose(out_fd);

    if (!ever_locked) begin
      $error("frame sync never locked");
      errors++;
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
