// =============================================================================
// tb_cpe.sv : carrier-phase estimator testbench
// =============================================================================

module tb_cpe
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ERR_SLOTS = gsv_mimo_pkg::err_slots(P);
  localparam int MAX_CYCLES = 400000;
  localparam int MODE_DELAY = 24;

  logic                                     clk = 1'b0;
  logic                                     rst_n;
  sb_t                                      sb;
  logic        [  COUNT_W-1:0]              count;
  sym_t        [    SLOTS-1:0]              x;
  sym_t        [    SLOTS-1:0]              y;
  logic        [    SEQ_W-1:0]              seq;
  logic        [    SLOTS-1:0]              err;
  logic        [    SLOTS-1:0][PHASE_W-1:0] phase;
  param_bank_t                              bank;
  cpe_ctrl_t                                ctrl;
  cpe_status_t                              status;
  sb_t                                      out_sb;
  logic        [  COUNT_W-1:0]              out_count;
  sym_t        [    SLOTS-1:0]              out_x;
  sym_t        [    SLOTS-1:0]              out_y;
  logic        [    SLOTS-1:0][        1:0] step_x;
  logic        [    SLOTS-1:0][        1:0] step_y;
  logic        [ERR_SLOTS-1:0]              dd_valid;
  logic        [    SEQ_W-1:0]              dd_seq;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0] dd_slot;
  sym_t        [ERR_SLOTS-1:0]              dd_err_x;
  sym_t        [ERR_SLOTS-1:0]              dd_err_y;

  always #5 clk = ~clk;

  gsv_cpe #(
      .P(P)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_sb      (sb),
      .i_count   (count),
      .i_x       (x),
      .i_y       (y),
      .i_seq     (seq),
      .i_err     (err),
      .i_phase   (phase),
      .i_bank    (bank),
      .i_ctrl    (ctrl),
      .o_status  (status),
      .o_sb      (out_sb),
      .o_count   (out_count),
      .o_x       (out_x),
      .o_y       (out_y),
      .o_step_x  (step_x),
      .o_step_y  (step_y),
      .o_dd_valid(dd_valid),
      .o_dd_seq  (dd_seq),
      .o_dd_slot (dd_slot),
      .o_dd_err_x(dd_err_x),
      .o_dd_err_y(dd_err_y)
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
  // Stimulus, one line per cycle
  // ---------------------------------------------------------------------------
  string dir;
  int    stim_fd;
  int    out_fd;
  int    param_fd;
  int    total;
  int    checks = 0;
  int    errors = 0;
  int    field[19];
  logic [SLOTS-1:0] err_field;
  int    value;
  int    qpsk_cycles = 0;

  typedef struct packed {
    logic               blk_start;
    logic [COUNT_W-1:0] count;
  } beat_t;

  beat_t expect_q[$];
  beat_t got;

  task automatic read_cycle();
    for (int f = 0; f < 18; f++) void'($fscanf(stim_fd, "%h", field[f]));
    void'($fscanf(stim_fd, "%h", err_field));
    rst_n               = field[0][0];
    ctrl.en             = field[1][0];
    ctrl.hold           = field[2][0];
    ctrl.tracker_en     = field[3][0];
    ctrl.recover_blocks = 8'(field[4]);
    for (int s = 0; s < 2; s++) begin
      bank[s].qpsk       = field[5][0];
      bank[s].cpe_win    = 7'(field[6]);
      bank[s].cpe_win2   = 7'(field[7]);
      bank[s].weight_in  = 4'(field[8]);
      bank[s].weight_out = 4'(field[9]);
      bank[s].ring_ratio = RATIO_W'(field[10]);
      bank[s].ring_min   = RATIO_W'(field[11]);
      bank[s].cpe_joint  = field[17][0];
    end
    sb.valid     = field[12][0];
    sb.blk_start = field[13][0];
    sb.set       = field[14][0];
    count        = COUNT_W'(field[15]);
    seq          = SEQ_W'(field[16]);
    err          = err_field;
    for (int i = 0; i < SLOTS; i++) begin
      void'($fscanf(stim_fd, "%h", value));
      x[i].re = SYM_W'(value);
      void'($fscanf(stim_fd, "%h", value));
      x[i].im = SYM_W'(value);
      void'($fscanf(stim_fd, "%h", value));
      y[i].re = SYM_W'(value);
      void'($fscanf(stim_fd, "%h", value));
      y[i].im = SYM_W'(value);
      void'($fscanf(stim_fd, "%h", value));
      phase[i] = PHASE_W'(value);
    end
  endtask

  task automatic write_cycle();
    $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h", rst_n, status.radii_valid,
            status.radius_in, status.radius_out, status.thresh, status.collapse, out_sb.valid,
            out_sb.blk_start, out_count, step_x, step_y);
    for (int i = 0; i < SLOTS; i++) begin
      $fwrite(out_fd, " %h %h %h %h", out_x[i].re, out_x[i].im, out_y[i].re, out_y[i].im);
    end
    $fwrite(out_fd, " %h %0d", dd_valid, dd_seq);
    for (int e = 0; e < ERR_SLOTS; e++) begin
      $fwrite(out_fd, " %0d %h %h %h %h", dd_slot[e], dd_err_x[e].re, dd_err_x[e].im,
              dd_err_y[e].re, dd_err_y[e].im);
    end
    $fwrite(out_fd, "\n");
  endtask

  // ---------------------------------------------------------------------------
  // Beat order and counts through the estimator
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (sb.valid) expect_q.push_back('{sb.blk_start, count});
      if (out_sb.valid) begin
        if (expect_q.size() == 0) begin
          $error("output beat with no input beat");
          errors++;
        end else begin
          got = expect_q.pop_front();
          checks++;
          if (got != beat_t'{out_sb.blk_start, out_count}) begin
            $error("beat %0d: count %0d, expected %0d", cycles, out_count, got.count);
            errors++;
          end
        end
      end
      // The mode reaches the tracker MODE_DELAY cycles after the bank
      qpsk_cycles = bank[0].qpsk ? qpsk_cycles + 1 : 0;
      if (status.collapse && qpsk_cycles > MODE_DELAY) begin
        $error("collapse flagged in QPSK mode");
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker state after each block update
  // ---------------------------------------------------------------------------
  // The collapse radius moves last, in the cycle after stage 4. The block count
  // is read before that edge, because the next block may enter the update then.
  int update_fd;
  int update_count;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_tracker.stage_r[4]) begin
      update_count = int'(u_dut.u_tracker.block_r.inner_n) + int'(u_dut.u_tracker.block_r.outer_n);
      #1;
      $fwrite(update_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycles, update_count,
              u_dut.u_tracker.radius_in_r, u_dut.u_tracker.radius_out_r,
              u_dut.u_tracker.radius_mean_r, u_dut.u_tracker.collapse_in_r,
              u_dut.u_tracker.warmup_r, u_dut.u_tracker.collapse_r, u_dut.u_tracker.recover_r);
    end
  end

  initial begin
    bank = '0;
    ctrl = '0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    param_fd = $fopen({dir, "/param.txt"}, "r");
    if (param_fd == 0) $fatal(1, "no param.txt");
    void'($fscanf(param_fd, "%d", total));
    $fclose(param_fd);
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    out_fd = $fopen({dir, "/out.txt"}, "w");
    update_fd = $fopen({dir, "/updates.txt"}, "w");
    if (stim_fd == 0 || out_fd == 0 || update_fd == 0) $fatal(1, "cannot open files in %s", dir);

    for (int c = 0; c < total; c++) begin
      read_cycle();
      @(posedge clk);
      #1;
      write_cycle();
    end

    // let an update line of the last edge be written first
    #1;
    $fclose(stim_fd);
    $fclose(out_fd);
    $fclose(update_fd);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
