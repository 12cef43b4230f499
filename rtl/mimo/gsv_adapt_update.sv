// =============================================================================
// gsv_adapt_update.sv : block control, tap update, centering and rebuild
// =============================================================================

module gsv_adapt_update
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_adapt_rom_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = (P >= 16) ? P / 16 : 1,
    localparam int ACC_W     = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_active,
    input logic              i_reinit,
    input adapt_mode_e       i_mode,
    /* verilator lint_off UNUSEDSIGNAL */  // mode, hold and reinit arrive on their own ports
    input adapt_ctrl_t       i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [3:0] i_half_taps,
    input logic              i_cma_fast,

    input  logic                                       i_grad_beat,
    input  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] i_acc_re,
    input  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] i_acc_im,
    output logic                                       o_grad_enable,
    output logic                                       o_grad_clear,
    output logic                                       o_grad_restart,

    output tap_set_t                   o_taps,
    output logic                       o_tap_load,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic                       o_update,
    output logic                       o_mode_change,
    output logic                       o_sing_event
);

  localparam int S = SLACK_SYM;
  localparam int CENTRE = (MAX_TAPS - 1) / 2;
  // A beat sums ERR_SLOTS error slots, and the loop delay in symbols grows with P,
  // so the step is scaled by about 1/sqrt(ERR_SLOTS) to let one setting serve every build.
  localparam int STEP_BASE = 8 + $clog2(ERR_SLOTS) / 2;
  localparam int UPD_STAGES = 3;  // round, shift, add
  localparam int TEST_LAT = 15;  // tap tests settle after a load
  localparam int FLUSH = 8;  // gradient pipeline and accumulator
  localparam int SING_HOLDOFF = 16;  // updates without a singularity test after a rebuild

  // ---------------------------------------------------------------------------
  // Mode changes and flushes
  // ---------------------------------------------------------------------------
  adapt_mode_e                       mode_r;
  logic                              mode_change;
  logic        [$clog2(FLUSH+1)-1:0] flush_r;
  logic                              flushing;
  logic                              restart_taps;

  assign mode_change = (i_mode != mode_r);
  assign flushing    = (flush_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mode_r <= ADAPT_OFF;
    else mode_r <= i_mode;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_r <= '0;
    else if (mode_change || i_reinit || restart_taps) flush_r <= ($clog2(FLUSH + 1))'(FLUSH);
    else if (flushing) flush_r <= flush_r - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  logic [           7:0] beats_r;
  logic [           7:0] block_beats;
  logic                  block_end;
  logic [UPD_STAGES-1:0] upd_r;
  logic                  busy;
  logic                  finish;
  logic [           3:0] half_taps_r;

  assign block_beats = (i_ctrl.acc_beats == '0) ? 8'd1 : i_ctrl.acc_beats;
  assign busy = (upd_r != '0);
  assign block_end      = i_grad_beat && (beats_r + 8'd1 >= block_beats) && !busy && i_active &&
                          !flushing;
  // An update that ends in the cycle of a mode change is dropped, since its gradient
  // holds errors of the previous mode.
  assign finish = upd_r[UPD_STAGES-1] && i_active && !i_reinit && !flushing && !mode_change;
  assign o_grad_enable = i_active && !flushing;
  assign o_grad_clear = !i_active || i_reinit || flushing || mode_change;
  assign o_grad_restart = block_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active || i_reinit || flushing || mode_change) begin
      beats_r <= '0;
      upd_r   <= '0;
    end else begin
      upd_r <= {upd_r[UPD_STAGES-2:0], block_end};
      if (block_end) beats_r <= '0;
      else if (i_grad_beat && beats_r != 8'hff) beats_r <= beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end) half_taps_r <= i_half_taps;
  end

  // ---------------------------------------------------------------------------
  // Step per mode, with a gear shift from a larger step after each mode entry
  // ---------------------------------------------------------------------------
  logic [3:0] mode_step;
  logic [1:0] gear_r;
  logic [7:0] gear_count_r;
  logic [4:0] step;
  logic [4:0] step_r;

  always_comb begin
    case (i_mode)
      ADAPT_RDE: mode_step = i_ctrl.rde_step;
      ADAPT_DD:  mode_step = i_ctrl.dd_step;
      default:   mode_step = i_ctrl.cma_step;
    endcase
  end

  // Rings close together (and QPSK) give CMA a strong pull and a low error floor, so
  // their CMA step is doubled. Far rings keep the programmed step, which they need.
  assign step = 5'(STEP_BASE) + 5'(mode_step) - 5'(gear_r) -
                5'(i_cma_fast && (i_mode == ADAPT_CMA));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mode_change || i_reinit) begin
      gear_r       <= i_ctrl.gear;
      gear_count_r <= '0;
    end else if (finish && gear_r != '0) begin
      if (gear_count_r + 8'd1 >= i_ctrl.gear_updates) begin
        gear_r       <= gear_r - 1'b1;
        gear_count_r <= '0;
      end else begin
        gear_count_r <= gear_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap update: rounding add, shift, tap add
  // ---------------------------------------------------------------------------
  tap_set_t taps_r;
  logic signed [OFFSET_W-1:0] offset_r;
  tap_set_t taps_new_r;
  tap_set_t taps_mask;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W:0] round_re_r;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W:0] round_im_r;
  logic signed [3:0][MAX_TAPS-1:0][TAP_W+1:0] step_re_r;
  logic signed [3:0][MAX_TAPS-1:0][TAP_W+1:0] step_im_r;
  logic signed [ACC_W:0] half;

  function automatic logic signed [TAP_W+1:0] sat_step(input logic signed [ACC_W:0] value);
    if (value > (ACC_W + 1)'(32767)) return (TAP_W + 2)'(32767);
    if (value < (ACC_W + 1)'(-32768)) return (TAP_W + 2)'(-32768);
    return value[TAP_W+1:0];
  endfunction

  function automatic logic signed [TAP_W-1:0] sat_tap(input logic signed [TAP_W+2:0] value);
    if (value > (TAP_W + 3)'(8191)) return TAP_W'(8191);
    if (value < (TAP_W + 3)'(-8192)) return TAP_W'(-8192);
    return value[TAP_W-1:0];
  endfunction

  function automatic logic signed [TAP_W-1:0] neg_tap(input logic signed [TAP_W-1:0] value);
    return sat_tap(-(TAP_W + 3)'(value));
  endfunction

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        taps_mask[f][i] = (i - CENTRE <= int'(half_taps_r)) &&
                          (CENTRE - i <= int'(half_taps_r)) ? '1 : '0;
      end
    end
  end

  assign half = (ACC_W + 1)'(1) <<< (step - 1'b1);

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      step_r <= step;
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          round_re_r[f][i] <= (ACC_W + 1)'($signed(i_acc_re[f][i])) + half;
          round_im_r[f][i] <= (ACC_W + 1)'($signed(i_acc_im[f][i])) + half;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        step_re_r[f][i] <= sat_step($signed(round_re_r[f][i]) >>> step_r);
        step_im_r[f][i] <= sat_step($signed(round_im_r[f][i]) >>> step_r);
        taps_new_r[f][i].re <= sat_tap(
            (TAP_W + 3)'(taps_r[f][i].re) + (TAP_W + 3)'($signed(step_re_r[f][i]))
        );
        taps_new_r[f][i].im <= sat_tap(
            (TAP_W + 3)'(taps_r[f][i].im) + (TAP_W + 3)'($signed(step_im_r[f][i]))
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Centering and singularity tests on the current taps
  // ---------------------------------------------------------------------------
  logic        late;
  logic        early;
  logic [31:0] energy;
  logic        singular;

  gsv_adapt_center u_center (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_taps  (taps_r),
      .o_late  (late),
      .o_early (early),
      .o_energy(energy)
  );

  gsv_adapt_sing u_sing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_taps    (taps_r),
      .i_energy  (energy),
      .i_shift   (i_ctrl.sing_shift),
      .o_singular(singular)
  );

  // ---------------------------------------------------------------------------
  // Next tap set
  // ---------------------------------------------------------------------------
  tap_set_t start;
  tap_set_t shift_older;
  tap_set_t shift_newer;
  tap_set_t rebuilt;
  logic     move_older;
  logic     move_newer;
  logic     rebuild;

  // The start is a low-pass rather than a spike, because the part of a spike above
  // the signal band is driven only by noise and would stay in the taps for good.
  always_comb begin
    start = '0;
    for (int k = 0; k < START_LEN; k++) begin
      start[FILT_XX][CENTRE-START_LEN/2+k].re = START_TAPS[k];
      start[FILT_YY][CENTRE-START_LEN/2+k].re = START_TAPS[k];
    end
  end

  // late taps move towards tap 0 and c decreases, early taps the other way
  always_comb begin
    shift_older = '0;
    shift_newer = '0;
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS - 2; i++) begin
        shift_older[f][i]   = taps_r[f][i+2];
        shift_newer[f][i+2] = taps_r[f][i];
      end
    end
  end

  always_comb begin
    rebuilt = taps_new_r;
    for (int i = 0; i < MAX_TAPS; i++) begin
      rebuilt[FILT_YY][i].re = taps_new_r[FILT_XX][MAX_TAPS-1-i].re;
      rebuilt[FILT_YY][i].im = neg_tap(taps_new_r[FILT_XX][MAX_TAPS-1-i].im);
      rebuilt[FILT_YX][i].re = neg_tap(taps_new_r[FILT_XY][MAX_TAPS-1-i].re);
      rebuilt[FILT_YX][i].im = taps_new_r[FILT_XY][MAX_TAPS-1-i].im;
    end
  end

  // A rebuilt Y output needs a few blocks to settle before its DC response means anything.
  logic [$clog2(SING_HOLDOFF+1)-1:0] sing_holdoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit) sing_holdoff_r <= '0;
    else if (finish && rebuild) sing_holdoff_r <= ($clog2(SING_HOLDOFF + 1))'(SING_HOLDOFF);
    else if (finish && sing_holdoff_r != '0) sing_holdoff_r <= sing_holdoff_r - 1'b1;
  end

  // The tests lag the taps by TEST_LAT cycles. That is harmless after an ordinary update, but
  // after a move or a rebuild the old result would ask for the same change again.
  logic [$clog2(TEST_LAT+1)-1:0] test_wait_r;
  logic                          tests_ready;

  assign tests_ready = (test_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit || restart_taps) test_wait_r <= ($clog2(TEST_LAT + 1))'(TEST_LAT);
    else if (!tests_ready) test_wait_r <= test_wait_r - 1'b1;
  end

  assign move_older = i_ctrl.center_en && tests_ready && late && (offset_r > -OFFSET_W'(S));
  assign move_newer = i_ctrl.center_en && tests_ready && early && !late &&
                      (offset_r < OFFSET_W'(S));
  assign rebuild    = i_ctrl.sing_en && tests_ready && singular && !move_older && !move_newer &&
                      (sing_holdoff_r == '0);
  assign restart_taps = finish && (move_older || move_newer || rebuild);

  logic tap_load_r;
  logic update_r;
  logic sing_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r     <= start;
      offset_r   <= '0;
      tap_load_r <= 1'b0;
    end else if (i_reinit) begin
      taps_r     <= start;
      offset_r   <= '0;
      tap_load_r <= 1'b1;
    end else if (finish) begin
      tap_load_r <= 1'b1;
      if (move_older) begin
        taps_r   <= shift_older & taps_mask;
        offset_r <= offset_r - 1'b1;
      end else if (move_newer) begin
        taps_r   <= shift_newer & taps_mask;
        offset_r <= offset_r + 1'b1;
      end else if (rebuild) begin
        taps_r <= rebuilt & taps_mask;
      end else begin
        taps_r <= taps_new_r & taps_mask;
      end
    end else begin
      tap_load_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r     <= 1'b0;
      sing_event_r <= 1'b0;
    end else begin
      update_r     <= finish;
      sing_event_r <= finish && rebuild;
    end
  end

  assign o_taps        = taps_r;
  assign o_tap_load    = tap_load_r;
  assign o_offset      = offset_r;
  assign o_update      = update_r;
  assign o_mode_change = mode_change;
  assign o_sing_event  = sing_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_load_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_load && $past(
      i_rst_n
  ) && !$past(
      i_reinit
  ) |-> $past(
      finish
  ));

  a_block_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_end |-> !busy);

  // The first update after a mode change comes from a block of the new mode only.
  a_fresh_after_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_change |=> !o_update [* FLUSH]);

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_offset >= -OFFSET_W'(S) && o_offset <= OFFSET_W'(S));

endmodule
