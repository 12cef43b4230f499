// =============================================================================
// tb_tags.sv : sideband tags through both carrier units
// =============================================================================

module tb_tags
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 16
);

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ERR_SLOTS = gsv_mimo_pkg::err_slots(P);
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int SUM_LAT = 1 + PREFIX_LAT + 3;
  localparam int POL_LAT = 17 + 3 + SINCOS_LAT + (SUM_LAT + JOINT_LAT + 18) + (PREFIX_LAT + 3)
      + (ROTATE_LAT + 1) + (SUM_LAT + 17) + 1;
  localparam int CPE_LATENCY = 1 + POL_LAT + 1 + ROTATE_LAT;
  localparam int FOE_LATENCY = 1 + $clog2($clog2(SLOTS) + 1) + ROTATE_LAT;
  localparam int HISTORY = 256;
  localparam int IDLE_CYCLES = 300;
  localparam int TRAFFIC_CYCLES = 1500;
  localparam int MAX_CYCLES = 20000;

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
  foe_ctrl_t                                foe_ctrl;
  cpe_ctrl_t                                cpe_ctrl;

  /* verilator lint_off UNUSEDSIGNAL */
  foe_status_t                              foe_status;
  logic        [    NCO_W-1:0]              foe_residual;
  sb_t                                      foe_sb;
  logic        [  COUNT_W-1:0]              foe_count;
  sym_t        [    SLOTS-1:0]              foe_x;
  sym_t        [    SLOTS-1:0]              foe_y;
  logic        [    SEQ_W-1:0]              foe_seq;
  logic        [    SLOTS-1:0]              foe_err;
  logic        [    SLOTS-1:0][PHASE_W-1:0] foe_phase;
  cpe_status_t                              cpe_status;
  sb_t                                      cpe_sb;
  logic        [  COUNT_W-1:0]              cpe_count;
  sym_t        [    SLOTS-1:0]              cpe_x;
  sym_t        [    SLOTS-1:0]              cpe_y;
  logic        [    SLOTS-1:0][        1:0] step_x;
  logic        [    SLOTS-1:0][        1:0] step_y;
  logic        [ERR_SLOTS-1:0]              dd_valid;
  logic        [    SEQ_W-1:0]              dd_seq;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0] dd_slot;
  sym_t        [ERR_SLOTS-1:0]              dd_err_x;
  sym_t        [ERR_SLOTS-1:0]              dd_err_y;
  /* verilator lint_on UNUSEDSIGNAL */

  always #5 clk = ~clk;

  gsv_foe #(
      .P(P)
  ) u_foe (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_sb      (sb),
      .i_count   (count),
      .i_x       (x),
      .i_y       (y),
      .i_seq     (seq),
      .i_err     (err),
      .i_thresh  (RADIUS_W'(300)),
      .i_bank    (bank),
      .i_ctrl    (foe_ctrl),
      .o_status  (foe_status),
      .o_residual(foe_residual),
      .o_sb      (foe_sb),
      .o_count   (foe_count),
      .o_x       (foe_x),
      .o_y       (foe_y),
      .o_seq     (foe_seq),
      .o_err     (foe_err),
      .o_phase   (foe_phase)
  );

  gsv_cpe #(
      .P(P)
  ) u_cpe (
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
      .i_ctrl    (cpe_ctrl),
      .o_status  (cpe_status),
      .o_sb      (cpe_sb),
      .o_count   (cpe_count),
      .o_x       (cpe_x),
      .o_y       (cpe_y),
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
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Input sidebands are kept by cycle since reset. A valid CPE output carries
  // the tag of its own beat, which the realignment holds back by DEPTH valid
  // beats, so valid outputs are matched in order against the valid inputs. An
  // invalid output carries the tag of the oldest beat inside the unit: the
  // oldest valid beat not yet sent once it has reached the realignment, else
  // the input beat one unit latency back. Tags then leave in input order.
  typedef struct packed {
    logic blk_start;
    logic set;
    int   cycle;
  } tag_t;

  sb_t history[HISTORY];
  tag_t cpe_queue[$];
  tag_t got;
  int since_reset;
  int checks = 0;
  int errors = 0;
  int invalid_checks = 0;
  int held_checks = 0;
  int origin;
  sb_t expect_sb;
  logic expect_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      cpe_queue.delete();
    end else begin
      since_reset <= since_reset + 1;
      history[since_reset%HISTORY] = sb;
      if (sb.valid) cpe_queue.push_back('{sb.blk_start, sb.set, since_reset});

      if ($isunknown(foe_sb) || $isunknown(cpe_sb)) begin
        $error("cycle %0d: unknown sideband, foe %b, cpe %b", cycles, foe_sb, cpe_sb);
        errors++;
      end

      // Frequency estimator, every field with the unit latency
      if (since_reset >= FOE_LATENCY) begin
        expect_sb = history[(since_reset-FOE_LATENCY)%HISTORY];
        checks++;
        if (!expect_sb.valid) invalid_checks++;
        if (foe_sb !== expect_sb) begin
          $error("cycle %0d: foe sideband %b, expected %b", cycles, foe_sb, expect_sb);
          errors++;
        end
      end

      // Phase estimator, invalid beats
      if (since_reset >= CPE_LATENCY && !cpe_sb.valid) begin
        origin = since_reset - CPE_LATENCY;
        if (cpe_queue.size() > 0 && cpe_queue[0].cycle <= origin) begin
          expect_set = cpe_queue[0].set;
          held_checks++;
        end else begin
          expect_set = history[origin%HISTORY].set;
        end
        checks++;
        invalid_checks++;
        if (cpe_sb.set !== expect_set || cpe_sb.blk_start !== 1'b0) begin
          $error("cycle %0d: idle cpe sideband %b, expected set %b", cycles, cpe_sb, expect_set);
          errors++;
        end
      end

      // Phase estimator, valid beats in order
      if (cpe_sb.valid === 1'b1) begin
        if (since_reset < CPE_LATENCY || cpe_queue.size() == 0) begin
          $error("cycle %0d: cpe output beat with no input beat", cycles);
          errors++;
        end else begin
          got = cpe_queue.pop_front();
          checks++;
          if (cpe_sb.set !== got.set || cpe_sb.blk_start !== got.blk_start) begin
            $error("cycle %0d: cpe sideband %b, expected %b", cycles, cpe_sb, got);
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int block_gap = 0;

  task automatic drive(input bit valid, input bit toggle);
    sb.valid     = valid;
    // Blocks start 8 cycles apart, so that they respect the tracker spacing and
    // never reach its 4,096-symbol limit at P = 128
    sb.blk_start = valid && block_gap >= 8;
    block_gap    = sb.blk_start ? 0 : block_gap + 1;
    if (toggle && $urandom_range(2) == 0) sb.set = ~sb.set;
    count = valid ? COUNT_W'(P - 1 + $urandom_range(2)) : COUNT_W'($urandom);
    seq   = SEQ_W'($urandom);
    err   = SLOTS'(0);
    for (int i = 0; i < SLOTS; i++) begin
      x[i].re  = SYM_W'($urandom);
      x[i].im  = SYM_W'($urandom);
      y[i].re  = SYM_W'($urandom);
      y[i].im  = SYM_W'($urandom);
      phase[i] = PHASE_W'($urandom);
    end
    @(posedge clk);
    #1;
  endtask

  task automatic run_reset(input int length);
    rst_n = 1'b0;
    for (int c = 0; c < length; c++) drive(1'b0, 1'b1);
    rst_n = 1'b1;
  endtask

  initial begin
    bank = '0;
    for (int s = 0; s < 2; s++) begin
      bank[s].qpsk       = 1'b0;
      bank[s].cpe_win    = 7'd16;
      bank[s].cpe_win2   = 7'd16;
      bank[s].weight_in  = 4'd4;
      bank[s].weight_out = 4'd4;
      bank[s].ring_ratio = RATIO_W'(128);
      bank[s].ring_min   = RATIO_W'(96);
    end
    bank[1].qpsk = 1'b1;
    foe_ctrl = '{en: 1'b1, hold: 1'b0, first: 1'b0, shift: 4'd3, length: 8'd4};
    cpe_ctrl = '{en: 1'b1, hold: 1'b0, tracker_en: 1'b1, recover_blocks: 8'd2};
    sb = '0;

    // Idle after a reset from an unknown state
    run_reset(4);
    for (int c = 0; c < IDLE_CYCLES; c++) drive(1'b0, 1'b1);

    // Traffic with gaps, then reset in mid-traffic
    for (int c = 0; c < TRAFFIC_CYCLES; c++) drive($urandom_range(5) != 0, 1'b1);
    run_reset(3);
    for (int c = 0; c < IDLE_CYCLES / 2; c++) drive(1'b0, 1'b1);
    for (int c = 0; c < TRAFFIC_CYCLES; c++) drive($urandom_range(3) != 0, 1'b1);
    for (int c = 0; c < IDLE_CYCLES; c++) drive(1'b0, 1'b1);

    $display("%0d checks, %0d on invalid beats, %0d of them behind held beats", checks,
             invalid_checks, held_checks);
    if (errors == 0 && checks > 0 && invalid_checks > 0 && held_checks > 0)
      $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_foe_sb_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(foe_sb));
  a_cpe_sb_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cpe_sb));

endmodule
