// =============================================================================
// tb_gsv_adapt.sv : adaptation closed around the MIMO filter
// =============================================================================

module tb_gsv_adapt
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ERR_SLOTS = gsv_mimo_pkg::err_slots(P);
  localparam int STRIDE = gsv_mimo_pkg::err_stride(P);
  localparam int DD_DEPTH = 256;
  localparam int MAX_SYMBOLS = 400000;

  // ---------------------------------------------------------------------------
  // Clock, DUTs and wiring as in the top level
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  sb_t                                        in_sb;
  logic          [  COUNT_W-1:0]              in_count;
  smp_t          [    SLOTS-1:0][        1:0] in_x;
  smp_t          [    SLOTS-1:0][        1:0] in_y;
  logic          [    SEQ_W-1:0]              in_seq;
  logic          [    SLOTS-1:0]              in_err;
  param_bank_t                                bank;
  tap_set_t                                   taps;
  logic                                       tap_load;
  logic signed   [ OFFSET_W-1:0]              offset;
  sb_t                                        out_sb;
  logic          [  COUNT_W-1:0]              out_count;
  sym_t          [    SLOTS-1:0]              out_x;
  sym_t          [    SLOTS-1:0]              out_y;
  logic          [    SEQ_W-1:0]              out_seq;
  logic          [    SLOTS-1:0]              out_err;
  logic          [ERR_SLOTS-1:0]              dd_valid;
  logic          [    SEQ_W-1:0]              dd_seq;
  logic          [ERR_SLOTS-1:0][COUNT_W-1:0] dd_slot;
  sym_t          [ERR_SLOTS-1:0]              dd_err_x;
  sym_t          [ERR_SLOTS-1:0]              dd_err_y;
  adapt_ctrl_t                                ctrl;
  adapt_status_t                              status;

  gsv_adapt #(
      .P(P)
  ) u_adapt (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_sb    (in_sb),
      .i_in_count (in_count),
      .i_in_x     (in_x),
      .i_in_y     (in_y),
      .o_in_seq   (in_seq),
      .o_in_err   (in_err),
      .i_out_sb   (out_sb),
      .i_out_count(out_count),
      .i_out_x    (out_x),
      .i_out_y    (out_y),
      .i_out_seq  (out_seq),
      .i_out_err  (out_err),
      .i_dd_valid (dd_valid),
      .i_dd_seq   (dd_seq),
      .i_dd_slot  (dd_slot),
      .i_dd_err_x (dd_err_x),
      .i_dd_err_y (dd_err_y),
      .i_bank     (bank),
      .i_ctrl     (ctrl),
      .o_status   (status),
      .o_taps     (taps),
      .o_tap_load (tap_load),
      .o_offset   (offset)
  );

  gsv_mimo #(
      .P(P)
  ) u_mimo (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_sb      (in_sb),
      .i_count   (in_count),
      .i_x       (in_x),
      .i_y       (in_y),
      .i_seq     (in_seq),
      .i_err     (in_err),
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
  int watchdog = 200000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // DD errors: hard QPSK decision on the MIMO output, returned dd_lat beats
  // later as the carrier-phase estimator would
  // ---------------------------------------------------------------------------
  int                                dd_lat = 0;
  int                                dd_radius = 512;

  logic                              dd_line_valid     [DD_DEPTH];
  logic [    SEQ_W-1:0]              dd_line_seq       [DD_DEPTH];
  logic [ERR_SLOTS-1:0]              dd_line_slot_valid[DD_DEPTH];
  logic [ERR_SLOTS-1:0][COUNT_W-1:0] dd_line_slot      [DD_DEPTH];
  sym_t [ERR_SLOTS-1:0]              dd_line_x         [DD_DEPTH];
  sym_t [ERR_SLOTS-1:0]              dd_line_y         [DD_DEPTH];
  int                                dd_wr = 0;

  int                                train_lag = -1;
  int                                swap_until = -1;
  int                                x_error = 0;
  int                                y_error = 0;
  int                                error_until = -1;
  int                                out_index = 0;
  logic [          1:0]              tx_q              [       2] [MAX_SYMBOLS];

  function automatic sym_t point(input logic [1:0] q);
    sym_t d;
    d = '0;
    case (q)
      2'd0: d.re = SYM_W'(dd_radius);
      2'd1: d.im = SYM_W'(dd_radius);
      2'd2: d.re = -SYM_W'(dd_radius);
      default: d.im = -SYM_W'(dd_radius);
    endcase
    return d;
  endfunction

  function automatic sym_t decide(input sym_t z);
    int re_abs, im_abs;
    re_abs = (z.re >= 0) ? int'(z.re) : -int'(z.re);
    im_abs = (z.im >= 0) ? int'(z.im) : -int'(z.im);
    if (re_abs >= im_abs) return point(z.re >= 0 ? 2'd0 : 2'd2);
    return point(z.im >= 0 ? 2'd1 : 2'd3);
  endfunction

  function automatic sym_t difference(input sym_t d, input sym_t z);
    sym_t e;
    e.re = d.re - z.re;
    e.im = d.im - z.im;
    return e;
  endfunction

  // A term of fixed size on a random diagonal, added to the error, stands for an
  // output that still decides far from its points.
  function automatic sym_t unsettled(input sym_t e, input int size);
    int side;
    side = (size * 181) / 256;
    e.re = e.re + SYM_W'($urandom_range(1) ? side : -side);
    e.im = e.im + SYM_W'($urandom_range(1) ? side : -side);
    return e;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < DD_DEPTH; k++) dd_line_valid[k] <= 1'b0;
      dd_wr <= 0;
      out_index <= 0;
    end else begin
      dd_line_valid[dd_wr] <= out_sb.valid && (out_err != '0);
      dd_line_seq[dd_wr]   <= out_seq;
      if (out_sb.valid) out_index <= out_index + int'(out_count);
      for (int j = 0; j < ERR_SLOTS; j++) begin
        dd_line_slot_valid[dd_wr][j] <= 1'b0;
        for (int k = 0; k < STRIDE && j * STRIDE + k < SLOTS; k++) begin
          if (out_err[j*STRIDE+k]) begin
            int n;
            n = out_index + j * STRIDE + k - train_lag;
            dd_line_slot_valid[dd_wr][j] <= out_sb.valid;
            dd_line_slot[dd_wr][j]       <= COUNT_W'(j * STRIDE + k);
            if (train_lag >= 0) begin
              dd_line_x[dd_wr][j] <= difference(
                  point(n >= 0 ? tx_q[0][n] : 2'd0), out_x[j*STRIDE+k]
              );
              dd_line_y[dd_wr][j] <= difference(
                  point(n >= 0 ? tx_q[1][n] : 2'd0), out_y[j*STRIDE+k]
              );
            end else if (cycles < swap_until) begin
              // Y is trained on the decisions of X, so both outputs lock to one source.
              dd_line_x[dd_wr][j] <= difference(decide(out_x[j*STRIDE+k]), out_x[j*STRIDE+k]);
              dd_line_y[dd_wr][j] <= difference(decide(out_x[j*STRIDE+k]), out_y[j*STRIDE+k]);
            end else if (cycles < error_until) begin
              dd_line_x[dd_wr][j] <= unsettled(
                  difference(decide(out_x[j*STRIDE+k]), out_x[j*STRIDE+k]), x_error
              );
              dd_line_y[dd_wr][j] <= unsettled(
                  difference(decide(out_y[j*STRIDE+k]), out_y[j*STRIDE+k]), y_error
              );
            end else begin
              dd_line_x[dd_wr][j] <= difference(decide(out_x[j*STRIDE+k]), out_x[j*STRIDE+k]);
              dd_line_y[dd_wr][j] <= difference(decide(out_y[j*STRIDE+k]), out_y[j*STRIDE+k]);
            end
          end
        end
      end
      dd_wr <= (dd_wr + 1) % DD_DEPTH;
    end
  end

  // dd_lat counts cycles, and every test cycle carries a valid beat
  always_comb begin
    int rd;
    rd = (dd_wr - dd_lat + DD_DEPTH) % DD_DEPTH;
    dd_valid = (rst_n && dd_line_valid[rd] === 1'b1) ? dd_line_slot_valid[rd] : '0;
    dd_seq = dd_line_seq[rd];
    dd_slot = dd_line_slot[rd];
    dd_err_x = dd_line_x[rd];
    dd_err_y = dd_line_y[rd];
  end

  // ---------------------------------------------------------------------------
  // Delay-line rows against the filter's own tap inputs
  // ---------------------------------------------------------------------------
  // A row is written in the cycle its beat reaches the filter's multipliers, so the
  // stored window of each error slot must equal the samples the filter multiplies.
  int row_checks = 0;
  int row_errors = 0;
  int row_tag_failures = 0;

  for (genvar s = 0; s < SLOTS; s++) begin : g_row_check
    always @(posedge clk) begin
      if (rst_n && u_adapt.wr_en_r) begin
        for (int j = 0; j < ERR_SLOTS; j++) begin
          if (u_adapt.wr_slot_valid_r[j] && int'(u_adapt.wr_slot_r[j]) == s) begin
            for (int i = 0; i < MAX_TAPS; i++) begin
              if (u_adapt.wr_window_r[j][(31-i)/2][((31-i)%2)*20+:20] !==
                  u_mimo.g_slot[s].win_x[i] ||
                  u_adapt.wr_window_r[j][(31-i)/2][(2+(31-i)%2)*20+:20] !==
                  u_mimo.g_slot[s].win_y[i]) begin
                if (row_errors < 10) $error("row of slot %0d differs at tap %0d", s, i);
                row_errors++;
              end
            end
            row_checks++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold window: no update may appear while hold is high
  // ---------------------------------------------------------------------------
  int hold_from = -1;
  int hold_to = -1;

  always @(posedge clk) begin
    if (rst_n && status.update && cycles > hold_from + 1 && cycles <= hold_to)
      $error("update during hold at cycle %0d", cycles);
  end

  // ---------------------------------------------------------------------------
  // Output dump and status log
  // ---------------------------------------------------------------------------
  int   out_fd;
  int   log_fd;
  int   taps_fd;
  int   updates = 0;
  int   sing_events = 0;
  // error_power of the update before, held at full scale for coupling or recovery
  logic held_r = 1'b1;
  int   out_symbols = 0;

  always @(posedge clk) begin
    if (rst_n && out_sb.valid) begin
      for (int s = 0; s < int'(out_count); s++) begin
        $fwrite(out_fd, "%0d %0d %0d %0d\n", int'(out_x[s].re), int'(out_x[s].im),
                int'(out_y[s].re), int'(out_y[s].im));
      end
      out_symbols <= out_symbols + int'(out_count);
    end
    if (rst_n && dd_valid[0] && ctrl.mode == ADAPT_DD) begin
      $fwrite(log_fd, "dd %0d %0d %0d %0d %0d\n", cycles, int'(dd_err_x[0].re),
              int'(dd_err_x[0].im), int'(dd_err_y[0].re), int'(dd_err_y[0].im));
    end
    if (rst_n && status.update) begin
      $fwrite(log_fd, "update %0d %0d %0d %0d %0d %0d %0d\n", cycles, status.error_power,
              int'(status.offset), status.sing_event, status.center_limit, held_r, status.uneven);
      held_r  <= u_adapt.xcorr_high || u_adapt.recovering;
      updates <= updates + 1;
    end
    if (rst_n && tap_load) begin
      $fwrite(taps_fd, "%0d %0d", cycles, offset);
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++)
        $fwrite(taps_fd, " %0d %0d", int'(taps[f][i].re), int'(taps[f][i].im));
      end
      $fwrite(taps_fd, "\n");
    end
    if (rst_n && status.sing_event) sing_events <= sing_events + 1;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int stim_fd;

  function automatic int drive_line();
    int valid, cnt;
    int xr, xi, yr, yi;
    if ($fscanf(stim_fd, "%d %d", valid, cnt) != 2) return 0;
    in_sb.valid     = valid[0];
    in_sb.blk_start = 1'b0;
    in_sb.set       = 1'b0;
    in_count        = COUNT_W'(cnt);
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < 2; j++) begin
        void'($fscanf(stim_fd, "%d %d %d %d", xr, xi, yr, yi));
        in_x[s][j].re = SMP_W'(xr);
        in_x[s][j].im = SMP_W'(xi);
        in_y[s][j].re = SMP_W'(yr);
        in_y[s][j].im = SMP_W'(yi);
      end
    end
    return 1;
  endfunction

  initial begin
    string dir;
    int    value;
    int    more;
    int    reset_cycle;
    int    reinit_cycle;
    int    dd_cycle;
    int    rde_cycle;
    int    rde_clear;
    int    cma_cycle;
    int    sing_from;
    logic  sing_on;
    int    errors;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/mimo/adapt";
    stim_fd = $fopen({dir, "/adapt_stim.txt"}, "r");
    out_fd  = $fopen({dir, "/adapt_out.txt"}, "w");
    log_fd  = $fopen({dir, "/adapt_log.txt"}, "w");
    taps_fd = $fopen({dir, "/adapt_taps.txt"}, "w");
    if (stim_fd == 0 || out_fd == 0 || log_fd == 0) $fatal(1, "cannot open files in %s", dir);

    ctrl = '0;
    ctrl.mode = ADAPT_CMA;
    if ($value$plusargs("mode=%d", value)) ctrl.mode = adapt_mode_e'(value);
    // reset values of ADAPT_STEP
    ctrl.cma_step = (P > 16) ? 4'd8 : 4'd7;
    ctrl.rde_step = 4'd8;
    ctrl.dd_step = 4'd10;
    ctrl.gear = 2'd0;
    if ($value$plusargs("step=%d", value)) begin
      ctrl.cma_step = 4'(value);
      ctrl.rde_step = 4'(value);
      ctrl.dd_step  = 4'(value);
    end
    if ($value$plusargs("cma_step=%d", value)) ctrl.cma_step = 4'(value);
    if ($value$plusargs("rde_step=%d", value)) ctrl.rde_step = 4'(value);
    if ($value$plusargs("dd_step=%d", value)) ctrl.dd_step = 4'(value);
    if ($value$plusargs("gear=%d", value)) ctrl.gear = 2'(value);
    ctrl.gear_updates = 8'd16;
    if ($value$plusargs("gear_updates=%d", value)) ctrl.gear_updates = 8'(value);
    ctrl.acc_beats = 8'd8;
    if ($value$plusargs("acc=%d", value)) ctrl.acc_beats = 8'(value);
    if ($value$plusargs("center=%d", value)) ctrl.center_en = value[0];
    if ($value$plusargs("sing=%d", value)) ctrl.sing_en = value[0];
    ctrl.sing_shift = 4'd4;
    if ($value$plusargs("sing_shift=%d", value)) ctrl.sing_shift = 4'(value);
    if ($value$plusargs("leak=%d", value)) ctrl.leak_shift = 5'(value);
    sing_on   = ctrl.sing_en;
    sing_from = 0;
    void'($value$plusargs("sing_from=%d", sing_from));
    cma_cycle = -1;
    void'($value$plusargs("cma_at=%d", cma_cycle));
    if ($value$plusargs("dd_lat=%d", value)) dd_lat = value;
    if ($value$plusargs("dd_radius=%d", value)) dd_radius = value;
    if ($value$plusargs("swap_until=%d", value)) swap_until = value;
    if ($value$plusargs("x_error=%d", value)) x_error = value;
    if ($value$plusargs("y_error=%d", value)) y_error = value;
    if ($value$plusargs("error_until=%d", value)) error_until = value;
    void'($value$plusargs("hold_from=%d", hold_from));
    void'($value$plusargs("hold_to=%d", hold_to));
    if ($value$plusargs("train_lag=%d", value)) begin
      int tx_fd, qx, qy, k;
      train_lag = value;
      tx_fd = $fopen({dir, "/tx_q.txt"}, "r");
      if (tx_fd == 0) $fatal(1, "no symbol file for training");
      k = 0;
      while (k < MAX_SYMBOLS && $fscanf(
          tx_fd, "%d %d", qx, qy
      ) == 2) begin
        tx_q[0][k] = 2'(qx);
        tx_q[1][k] = 2'(qy);
        k++;
      end
    end
    reset_cycle = -1;
    void'($value$plusargs("reset_at=%d", reset_cycle));
    reinit_cycle = -1;
    void'($value$plusargs("reinit_at=%d", reinit_cycle));
    dd_cycle = -1;
    void'($value$plusargs("dd_at=%d", dd_cycle));
    rde_cycle = -1;
    void'($value$plusargs("rde_at=%d", rde_cycle));
    // As the sequencer: CMA goes on past rde_at while the outputs read coupled.
    rde_clear = 0;
    void'($value$plusargs("rde_clear=%d", rde_clear));
    bank = '0;
    bank[0].ring_ratio = 8'd128;
    bank[1].ring_ratio = 8'd128;
    if ($value$plusargs("ratio=%d", value)) begin
      bank[0].ring_ratio = 8'(value);
      bank[1].ring_ratio = 8'(value);
    end
    if ($value$plusargs("qpsk=%d", value)) begin
      bank[0].qpsk = value[0];
      bank[1].qpsk = value[0];
    end
    bank[0].num_taps = 5'd31;
    bank[1].num_taps = 5'd31;
    if ($value$plusargs("num_taps=%d", value)) begin
      bank[0].num_taps = 5'(value);
      bank[1].num_taps = 5'(value);
    end

    in_sb = '0;
    in_count = COUNT_W'(P);
    in_x = '0;
    in_y = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);

    more   = 1;
    errors = 0;
    while (more != 0) begin
      @(negedge clk);
      rst_n = !(cycles >= reset_cycle && cycles < reset_cycle + 3);
      ctrl.reinit = (cycles == reinit_cycle);
      ctrl.hold = (cycles >= hold_from && cycles < hold_to);
      ctrl.sing_en = sing_on && (cycles >= sing_from);
      if (cma_cycle >= 0 && cycles >= cma_cycle) ctrl.mode = ADAPT_CMA;
      else if (dd_cycle >= 0 && cycles >= dd_cycle) ctrl.mode = ADAPT_DD;
      else if (rde_cycle >= 0 && cycles >= rde_cycle &&
               (rde_clear == 0 || ctrl.mode == ADAPT_RDE || status.error_power != 16'hffff))
        ctrl.mode = ADAPT_RDE;
      more = drive_line();
    end
    in_sb = '0;
    repeat (200) @(negedge clk);

    $fclose(out_fd);
    $fclose(log_fd);
    $fclose(taps_fd);
    $display("adapt run: %0d cycles, %0d output symbols, %0d updates, %0d singularity events",
             cycles, out_symbols, updates, sing_events);
    // Convergence and separation are judged from the dump by the NumPy checker.
    $display("delay-line rows checked against the filter: %0d", row_checks);
    $display("row tag failures: %0d", row_tag_failures);
    if (updates == 0) $error("no tap update was made");
    else if (out_symbols == 0) $error("no output symbols");
    else if (row_checks == 0 || row_errors != 0) $error("%0d row mismatches", row_errors);
    else $display("TEST PASSED: %0d checks", updates + row_checks);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Row tag failures
  // ---------------------------------------------------------------------------
  // The property of a_row_tag in gsv_adapt, counted here through its action
  // block, so the count reaches the summary in a simulator that stops at a
  // failed assertion only when its error limit allows it to go on.
  a_row_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_adapt.err_valid_r && u_adapt.mode_active |-> u_adapt.row_seq == u_adapt.err_seq_r)
  else row_tag_failures++;

endmodule
