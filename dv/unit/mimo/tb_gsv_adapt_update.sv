// =============================================================================
// tb_gsv_adapt_update.sv : tap accumulators on given block gradients
// =============================================================================

module tb_gsv_adapt_update
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 16
);

  localparam int ACC_W = 32;
  localparam int CTRL_WORDS = 10;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                                                active;
  logic                                                reinit;
  adapt_mode_e                                         mode;
  adapt_mode_e                                         mode_y;
  adapt_ctrl_t                                         ctrl;
  logic        [         3:0]                          half_taps;
  logic                                                cma_fast;
  logic                                                grad_beat;
  logic signed [         3:0][MAX_TAPS-1:0][ACC_W-1:0] grad_re;
  logic signed [         3:0][MAX_TAPS-1:0][ACC_W-1:0] grad_im;
  logic                                                grad_enable;
  logic                                                grad_clear;
  logic                                                grad_restart;
  tap_set_t                                            taps;
  logic                                                tap_load;
  logic signed [OFFSET_W-1:0]                          offset;
  logic                                                update;
  logic                                                mode_change;
  logic                                                sing_event;

  gsv_adapt_update #(
      .P(P)
  ) u_update (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_active      (active),
      .i_reinit      (reinit),
      .i_mode        (mode),
      .i_mode_y      (mode_y),
      .i_flush       (1'b0),
      .i_recovering  (1'b0),
      .i_ctrl        (ctrl),
      .i_half_taps   (half_taps),
      .i_cma_fast    (cma_fast),
      .i_grad_beat   (grad_beat),
      .i_acc_re      (grad_re),
      .i_acc_im      (grad_im),
      .o_grad_enable (grad_enable),
      .o_grad_clear  (grad_clear),
      .o_grad_restart(grad_restart),
      .o_taps        (taps),
      .o_tap_load    (tap_load),
      .o_offset      (offset),
      .o_update      (update),
      .o_mode_change (mode_change),
      .o_sing_event  (sing_event)
  );

  // ---------------------------------------------------------------------------
  // Dumps: accumulators when they change, taps at every load
  // ---------------------------------------------------------------------------
  int cycles = 0;
  int acc_fd;
  int taps_fd;
  int acc_dumps = 0;
  int loads = 0;
  int updates = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n && u_update.acc_load_r) begin
      $fwrite(acc_fd, "%0d", cycles);
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          $fwrite(acc_fd, " %0d %0d", int'($signed(u_update.acc_re_r[f][i])), int'($signed
                  (u_update.acc_im_r[f][i])));
        end
      end
      $fwrite(acc_fd, "\n");
      acc_dumps <= acc_dumps + 1;
    end
    if (rst_n && tap_load) begin
      $fwrite(taps_fd, "%0d", cycles);
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          $fwrite(taps_fd, " %0d %0d", int'(taps[f][i].re), int'(taps[f][i].im));
        end
      end
      $fwrite(taps_fd, "\n");
      loads <= loads + 1;
    end
    if (rst_n && update) updates <= updates + 1;
    if (rst_n && (sing_event || offset != '0)) $error("tap test acted at cycle %0d", cycles);
  end

  // ---------------------------------------------------------------------------
  // Stimulus: controls, beat flag and block gradient of every cycle
  // ---------------------------------------------------------------------------
  int stim_fd;

  function automatic int drive_line();
    int words[CTRL_WORDS];
    int re, im;
    for (int k = 0; k < CTRL_WORDS; k++) begin
      if ($fscanf(stim_fd, "%d", words[k]) != 1) return 0;
    end
    grad_beat       = words[0][0];
    mode            = adapt_mode_e'(words[1]);
    mode_y          = adapt_mode_e'(words[2]);
    ctrl.cma_step   = 4'(words[3]);
    ctrl.dd_step    = 4'(words[4]);
    ctrl.acc_beats  = 8'(words[5]);
    ctrl.leak_shift = 5'(words[6]);
    half_taps       = 4'(words[7]);
    cma_fast        = words[8][0];
    reinit          = words[9][0];
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        void'($fscanf(stim_fd, "%d %d", re, im));
        grad_re[f][i] = ACC_W'(re);
        grad_im[f][i] = ACC_W'(im);
      end
    end
    return 1;
  endfunction

  initial begin
    string dir;
    int    value;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/mimo/update";
    stim_fd = $fopen({dir, "/update_stim.txt"}, "r");
    acc_fd  = $fopen({dir, "/update_acc.txt"}, "w");
    taps_fd = $fopen({dir, "/update_taps.txt"}, "w");
    if (stim_fd == 0 || acc_fd == 0 || taps_fd == 0) $fatal(1, "cannot open files in %s", dir);

    ctrl = '0;
    ctrl.rde_step = 4'd8;
    ctrl.gear = 2'd0;
    if ($value$plusargs("gear=%d", value)) ctrl.gear = 2'(value);
    ctrl.gear_updates = 8'd16;
    if ($value$plusargs("gear_updates=%d", value)) ctrl.gear_updates = 8'(value);
    ctrl.sing_shift = 4'd4;
    active = 1'b1;
    reinit = 1'b0;
    mode = ADAPT_DD;
    mode_y = ADAPT_DD;
    half_taps = 4'd15;
    cma_fast = 1'b0;
    grad_beat = 1'b0;
    grad_re = '0;
    grad_im = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (drive_line() != 0) @(negedge clk);
    grad_beat = 1'b0;
    reinit = 1'b0;
    repeat (20) @(negedge clk);

    $fclose(acc_fd);
    $fclose(taps_fd);
    $display("update run: %0d cycles, %0d accumulator changes, %0d loads, %0d updates", cycles,
             acc_dumps, loads, updates);
    if (updates == 0 || loads == 0) $error("no update was made");
    else $display("TEST PASSED: %0d dumps", acc_dumps + loads);
    $finish;
  end

endmodule
