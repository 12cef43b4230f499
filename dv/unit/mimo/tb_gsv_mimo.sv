// =============================================================================
// tb_gsv_mimo.sv : MIMO filter against the bit-exact model
// =============================================================================

module tb_gsv_mimo
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int WATCHDOG = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                            clk = 1'b0;
  logic                            rst_n;
  sb_t                             sb;
  logic        [ COUNT_W-1:0]      count;
  smp_t        [   SLOTS-1:0][1:0] x;
  smp_t        [   SLOTS-1:0][1:0] y;
  logic        [   SEQ_W-1:0]      seq;
  logic        [   SLOTS-1:0]      err;
  param_bank_t                     bank;
  tap_set_t                        taps;
  logic                            tap_load;
  logic signed [OFFSET_W-1:0]      offset;

  sb_t                             out_sb;
  logic        [ COUNT_W-1:0]      out_count;
  sym_t        [   SLOTS-1:0]      out_x;
  sym_t        [   SLOTS-1:0]      out_y;
  logic        [   SEQ_W-1:0]      out_seq;
  logic        [   SLOTS-1:0]      out_err;

  always #1 clk = ~clk;

  gsv_mimo #(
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
      .i_bank    (bank),
      .i_taps    (taps),
      .i_tap_load(tap_load),
      .i_offset  (offset),
      .o_sb      (out_sb),
      .o_count   (out_count),
      .o_x       (out_x),
      .o_y       (out_y),
      .o_seq     (out_seq),
      .o_err     (out_err)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  int exp_fd;
  int checks = 0;
  int errors = 0;
  int beats = 0;

  task automatic check_beat();
    int exp_count, exp_seq, got;
    logic [SLOTS-1:0] exp_err;
    int xr, xi, yr, yi;
    got = $fscanf(exp_fd, "%d %d %h", exp_count, exp_seq, exp_err);
    if (got != 3) begin
      $error("output beat %0d has no expected entry", beats);
      errors++;
      return;
    end
    if (out_count != COUNT_W'(exp_count) || out_seq != SEQ_W'(exp_seq) || out_err != exp_err) begin
      $error("beat %0d: count %0d seq %0d err %h, expected %0d %0d %h", beats, out_count, out_seq,
             out_err, exp_count, exp_seq, exp_err);
      errors++;
    end
    checks++;
    for (int s = 0; s < exp_count; s++) begin
      got = $fscanf(exp_fd, "%d %d %d %d", xr, xi, yr, yi);
      if (out_x[s].re != SYM_W'(xr) || out_x[s].im != SYM_W'(xi) ||
          out_y[s].re != SYM_W'(yr) || out_y[s].im != SYM_W'(yi)) begin
        if (errors < 20)
          $error(
              "beat %0d slot %0d: x %0d %0d y %0d %0d, expected %0d %0d %0d %0d",
              beats,
              s,
              out_x[s].re,
              out_x[s].im,
              out_y[s].re,
              out_y[s].im,
              xr,
              xi,
              yr,
              yi
          );
        errors++;
      end
      checks++;
    end
    beats++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int stim_fd;
  int taps_fd;
  int loads = 0;

  task automatic drive_idle();
    rst_n    = 1'b1;
    sb       = '0;
    count    = COUNT_W'(P);
    x        = '0;
    y        = '0;
    seq      = '0;
    err      = '0;
    tap_load = 1'b0;
    offset   = '0;
  endtask

  task automatic read_taps();
    int value;
    for (int part = 0; part < 2; part++) begin
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          if ($fscanf(taps_fd, "%d", value) != 1) $fatal(1, "tap file short at load %0d", loads);
          if (part == 0) taps[f][i].re = TAP_W'(value);
          else taps[f][i].im = TAP_W'(value);
        end
      end
    end
    loads++;
  endtask

  // Returns 0 at the end of the stimulus.
  function automatic int drive_line();
    int rst, valid, set, cnt, load, off, nt0, nt1, sq;
    logic [SLOTS-1:0] er;
    int xr, xi, yr, yi;
    if ($fscanf(
            stim_fd,
            "%d %d %d %d %d %d %d %d %d %h",
            rst,
            valid,
            set,
            cnt,
            load,
            off,
            nt0,
            nt1,
            sq,
            er
        ) != 10)
      return 0;
    rst_n            = (rst == 0);
    sb.valid         = valid[0];
    sb.blk_start     = 1'b0;
    sb.set           = set[0];
    count            = COUNT_W'(cnt);
    tap_load         = load[0];
    offset           = OFFSET_W'(off);
    bank[0].num_taps = 5'(nt0);
    bank[1].num_taps = 5'(nt1);
    seq              = SEQ_W'(sq);
    err              = er;
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < 2; j++) begin
        void'($fscanf(stim_fd, "%d %d %d %d", xr, xi, yr, yi));
        x[s][j].re = SMP_W'(xr);
        x[s][j].im = SMP_W'(xi);
        y[s][j].re = SMP_W'(yr);
        y[s][j].im = SMP_W'(yi);
      end
    end
    return 1;
  endfunction

  initial begin
    string dir;
    int    more;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/mimo";
    stim_fd = $fopen({dir, "/mimo_stim.txt"}, "r");
    taps_fd = $fopen({dir, "/mimo_taps.txt"}, "r");
    exp_fd  = $fopen({dir, "/mimo_exp.txt"}, "r");
    if (stim_fd == 0 || taps_fd == 0 || exp_fd == 0) $fatal(1, "cannot open files in %s", dir);

    bank = '0;
    taps = '0;
    drive_idle();
    rst_n = 1'b0;

    more  = 1;
    while (more != 0) begin
      @(negedge clk);
      if (out_sb.valid) check_beat();
      more = drive_line();
      if (more != 0 && tap_load && rst_n) read_taps();
      else if (more == 0) drive_idle();
    end

    repeat (40) begin
      @(negedge clk);
      if (out_sb.valid) check_beat();
    end

    begin
      int extra;
      if ($fscanf(exp_fd, "%d", extra) == 1) begin
        $error("expected beats left over after %0d beats", beats);
        errors++;
      end
    end
    if (loads == 0 || beats == 0) begin
      $error("no loads or no beats checked");
      errors++;
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
