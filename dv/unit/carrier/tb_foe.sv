// =============================================================================
// tb_foe.sv : frequency estimator, NCO and rotator testbench
// =============================================================================

module tb_foe
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int NCO_LAT = $clog2($clog2(SLOTS) + 1);
  localparam int LATENCY = 1 + NCO_LAT + ROTATE_LAT;
  localparam int MAX_CYCLES = 400000;

  logic                                    clk = 1'b0;
  logic                                    rst_n;
  sb_t                                     sb;
  logic        [ COUNT_W-1:0]              count;
  sym_t        [   SLOTS-1:0]              x;
  sym_t        [   SLOTS-1:0]              y;
  logic        [   SEQ_W-1:0]              seq;
  logic        [   SLOTS-1:0]              err;
  logic        [RADIUS_W-1:0]              thresh;
  param_bank_t                             bank;
  foe_ctrl_t                               ctrl;
  foe_status_t                             status;
  logic        [   NCO_W-1:0]              residual;
  sb_t                                     out_sb;
  logic        [ COUNT_W-1:0]              out_count;
  sym_t        [   SLOTS-1:0]              out_x;
  sym_t        [   SLOTS-1:0]              out_y;
  logic        [   SEQ_W-1:0]              out_seq;
  logic        [   SLOTS-1:0]              out_err;
  logic        [   SLOTS-1:0][PHASE_W-1:0] out_phase;

  always #5 clk = ~clk;

  gsv_foe #(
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
      .i_thresh  (thresh),
      .i_bank    (bank),
      .i_ctrl    (ctrl),
      .o_status  (status),
      .o_residual(residual),
      .o_sb      (out_sb),
      .o_count   (out_count),
      .o_x       (out_x),
      .o_y       (out_y),
      .o_seq     (out_seq),
      .o_err     (out_err),
      .o_phase   (out_phase)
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
  int    rst_field;
  int    en_field;
  int    first_field;
  int    hold_field;
  int    shift_field;
  int    length_field;
  int    thresh_field;
  int    qpsk_field;
  int    valid_field;
  int    blk_field;
  int    set_field;
  int    count_field;
  int    seq_field;
  logic [SLOTS-1:0] err_field;
  int    value;
  int    since_reset;
  longint freq_expect;
  longint freq_tol;
  longint freq_error;
  longint freq_worst = 0;
  int    windows;
  int    window_start[4];
  int    window_end[4];
  logic  in_window;

  typedef struct packed {
    logic               blk_start;
    logic               set;
    logic [COUNT_W-1:0] count;
    logic [SEQ_W-1:0]   seq;
    logic [SLOTS-1:0]   err;
  } beat_t;

  beat_t expect_q[$];
  beat_t got;

  task automatic read_cycle();
    void'($fscanf(
        stim_fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        rst_field,
        en_field,
        first_field,
        hold_field,
        shift_field,
        length_field,
        thresh_field,
        qpsk_field,
        valid_field,
        blk_field,
        set_field,
        count_field,
        seq_field,
        err_field
    ));
    rst_n        = rst_field[0];
    ctrl.en      = en_field[0];
    ctrl.first   = first_field[0];
    ctrl.hold    = hold_field[0];
    ctrl.shift   = 4'(shift_field);
    ctrl.length  = 8'(length_field);
    thresh       = RADIUS_W'(thresh_field);
    bank[0].qpsk = qpsk_field[0];
    bank[1].qpsk = qpsk_field[0];
    sb.valid     = valid_field[0];
    sb.blk_start = blk_field[0];
    sb.set       = set_field[0];
    count        = COUNT_W'(count_field);
    seq          = SEQ_W'(seq_field);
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
    end
  endtask

  task automatic write_cycle();
    $fwrite(out_fd, "%0d %0d %h %h %0d %0d %0d %0d %h", rst_n, status.update, status.freq,
            residual, out_sb.valid, out_sb.blk_start, out_count, out_seq, out_err);
    for (int i = 0; i < SLOTS; i++) begin
      $fwrite(out_fd, " %h %h %h %h %h", out_x[i].re, out_x[i].im, out_y[i].re, out_y[i].im,
              out_phase[i]);
    end
    $fwrite(out_fd, "\n");
  endtask

  // ---------------------------------------------------------------------------
  // Pass-through check of the beat fields
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_q.delete();
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (sb.valid) expect_q.push_back('{sb.blk_start, sb.set, count, seq, err});
      if (since_reset < LATENCY && out_sb.valid) begin
        $error("valid output %0d cycles after reset", since_reset);
        errors++;
      end
      if (out_sb.valid) begin
        if (expect_q.size() == 0) begin
          $error("output beat with no input beat");
          errors++;
        end else begin
          got = expect_q.pop_front();
          checks++;
          if (got != beat_t'{out_sb.blk_start, out_sb.set, out_count, out_seq, out_err}) begin
            $error("beat fields differ at cycle %0d", cycles);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    bank = '0;
    ctrl = '0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    param_fd = $fopen({dir, "/param.txt"}, "r");
    if (param_fd == 0) $fatal(1, "no param.txt");
    void'($fscanf(param_fd, "%d %d %d %d", total, freq_expect, freq_tol, windows));
    for (int w = 0; w < windows; w++) begin
      void'($fscanf(param_fd, "%d %d", window_start[w], window_end[w]));
    end
    $fclose(param_fd);
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    out_fd  = $fopen({dir, "/out.txt"}, "w");
    if (stim_fd == 0 || out_fd == 0) $fatal(1, "cannot open files in %s", dir);

    for (int c = 0; c < total; c++) begin
      read_cycle();
      @(posedge clk);
      #1;
      write_cycle();
      in_window = 1'b0;
      for (int w = 0; w < windows; w++) begin
        if (c >= window_start[w] && c < window_end[w]) in_window = 1'b1;
      end
      if (in_window) begin
        // words a quarter turn per symbol apart are the same offset to the
        // estimator, and the assertions keep the word within one such range
        freq_error = longint'($signed(30'(status.freq - 32'(freq_expect))));
        checks++;
        if (freq_error > freq_tol || freq_error < -freq_tol) begin
          $error("cycle %0d: frequency word %0d, expected %0d within %0d", c, $signed(status.freq),
                 freq_expect, freq_tol);
          errors++;
        end
        if (freq_error > freq_worst) freq_worst = freq_error;
        if (-freq_error > freq_worst) freq_worst = -freq_error;
      end
    end
    $display("frequency word %0d at the end, expected %0d, worst error %0d", $signed(status.freq),
             freq_expect, freq_worst);

    $fclose(stim_fd);
    $fclose(out_fd);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
