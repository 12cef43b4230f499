// =============================================================================
// gsv_adapt_update.sv : block control, tap accumulators, centering and rebuild
// =============================================================================

module gsv_adapt_update
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_adapt_rom_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = err_slots(P),
    localparam int ACC_W     = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_active,
    input logic              i_reinit,
    input adapt_mode_e       i_mode,
    input adapt_mode_e       i_mode_y,
    input logic              i_flush,
    input logic              i_recovering,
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
  localparam int UPD_STAGES = 3;  // round, shift, leak, then the add at finish
  localparam int TEST_LAT = 16;  // tap tests settle after an accumulator change
  localparam int FLUSH = 8;  // gradient pipeline and accumulator
  localparam int SING_HOLDOFF = 16;  // updates untested after a rebuild or a recovery
  localparam int FRAC = TAP_FRAC;
  localparam int A_W = TAP_W + FRAC;
  localparam int DELTA_W = A_W + 1;
  localparam int ADJ_W = A_W + 2;
  localparam int ROUND_W = ACC_W + 1;
  localparam int LEFT_MAX = FRAC - 4;  // k is at least 4
  localparam int WIDE_W = ROUND_W + LEFT_MAX;

  typedef logic signed [A_W-1:0] acc_t;
  typedef acc_t [MAX_TAPS-1:0] acc_row_t;
  typedef acc_row_t [3:0] acc_set_t;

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
    else if (mode_change || i_reinit || restart_taps || i_flush)
      flush_r <= ($clog2(FLUSH + 1))'(FLUSH);
    else if (flushing) flush_r <= flush_r - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  logic [           7:0]      beats_r;
  logic [           7:0]      block_beats;
  logic                       block_end;
  logic [UPD_STAGES-1:0]      upd_r;
  logic                       finish;
  logic                       stop;
  logic [UPD_STAGES-1:0][3:0] half_taps_r;

  // A block may end in every cycle, since the accumulator add closes its loop in one stage.
  assign block_beats = (i_ctrl.acc_beats == '0) ? 8'd1 : i_ctrl.acc_beats;
  assign block_end = i_grad_beat && (beats_r + 8'd1 >= block_beats) && i_active && !flushing;
  assign stop = !i_active || i_reinit || flushing || mode_change || i_flush;
  // An update that ends in the cycle of a mode change is dropped, since its gradient
  // holds errors of the previous mode.
  assign finish = upd_r[UPD_STAGES-1] && !stop;
  assign o_grad_enable = i_active && !flushing;
  assign o_grad_clear = stop;
  assign o_grad_restart = block_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop) begin
      beats_r <= '0;
      upd_r   <= '0;
    end else begin
      upd_r <= {upd_r[UPD_STAGES-2:0], block_end};
      if (block_end) beats_r <= '0;
      else if (i_grad_beat && beats_r != 8'hff) beats_r <= beats_r + 1'b1;
    end
  end

  // the tap count travels with its update, since blocks may end in successive cycles
  always_ff @(posedge i_clk) begin
    half_taps_r <= {half_taps_r[UPD_STAGES-2:0], i_half_taps};
  end

  // ---------------------------------------------------------------------------
  // Step per output, with a gear shift from a larger step after each mode entry
  // ---------------------------------------------------------------------------
  adapt_mode_e [1:0]      out_mode;
  logic        [1:0][3:0] mode_step;
  logic        [1:0][4:0] step;
  logic        [1:0]      right;
  logic        [1:0][4:0] amount;
  logic        [1:0]      right_r;
  logic        [1:0][4:0] amount_r;
  logic        [1:0]      gear_r;
  logic        [7:0]      gear_count_r;

  assign out_mode[0] = i_mode;
  assign out_mode[1] = i_mode_y;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      // A blind output in DD mode has its errors back with the DD delay, so it takes the DD step.
      if (i_mode == ADAPT_DD) mode_step[a] = i_ctrl.dd_step;
      else if (out_mode[a] == ADAPT_RDE) mode_step[a] = i_ctrl.rde_step;
      else mode_step[a] = i_ctrl.cma_step;

      // Rings close together (and QPSK) give CMA a strong pull and a low error floor, so
      // their CMA step is doubled. Far rings keep the programmed step, which they need.
      step[a] = 5'(STEP_BASE) + 5'(mode_step[a]) - 5'(gear_r) -
                5'(i_cma_fast && (out_mode[a] == ADAPT_CMA) && (i_mode != ADAPT_DD));

      // G 2^(FRAC - k) on the accumulator scale
      right[a] = (step[a] > 5'(FRAC));
      amount[a] = right[a] ? step[a] - 5'(FRAC) : 5'(FRAC) - step[a];
    end
  end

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
  // Tap update: rounding add, shift, leak, accumulator add
  // ---------------------------------------------------------------------------
  acc_set_t                                     acc_re_r;
  acc_set_t                                     acc_im_r;
  logic signed [3:0][MAX_TAPS-1:0][ROUND_W-1:0] round_re_r;
  logic signed [3:0][MAX_TAPS-1:0][ROUND_W-1:0] round_im_r;
  logic signed [3:0][MAX_TAPS-1:0][DELTA_W-1:0] delta_re_r;
  logic signed [3:0][MAX_TAPS-1:0][DELTA_W-1:0] delta_im_r;
  logic signed [3:0][MAX_TAPS-1:0][  ADJ_W-1:0] adj_re_r;
  logic signed [3:0][MAX_TAPS-1:0][  ADJ_W-1:0] adj_im_r;
  logic        [1:0][ ROUND_W-1:0]              half;

  function automatic logic signed [DELTA_W-1:0] scale(input logic signed [ROUND_W-1:0] value,
                                                      input logic right_shift,
                                                      input logic [4:0] amount_shift);
    logic signed [WIDE_W-1:0] wide;
    if (right_shift) wide = WIDE_W'(value >>> amount_shift);
    else wide = WIDE_W'(value) <<< amount_shift;
    if (wide > WIDE_W'((1 <<< (DELTA_W - 1)) - 1)) return DELTA_W'((1 <<< (DELTA_W - 1)) - 1);
    if (wide < -WIDE_W'(1 <<< (DELTA_W - 1))) return DELTA_W'(-(1 <<< (DELTA_W - 1)));
    return wide[DELTA_W-1:0];
  endfunction

  function automatic acc_t sat_acc(input logic signed [ADJ_W:0] value);
    if (value > (ADJ_W + 1)'((1 <<< (A_W - 1)) - 1)) return acc_t'((1 <<< (A_W - 1)) - 1);
    if (value < -(ADJ_W + 1)'(1 <<< (A_W - 1))) return acc_t'(-(1 <<< (A_W - 1)));
    return value[A_W-1:0];
  endfunction

  function automatic acc_t neg_acc(input acc_t value);
    return sat_acc(-(ADJ_W + 1)'(value));
  endfunction

  function automatic logic signed [ADJ_W-1:0] leak(input acc_t value, input logic [4:0] leak_shift);
    if (leak_shift == '0) return '0;
    return ADJ_W'(value >>> leak_shift);
  endfunction

  // filters 0 and 1 feed output X, 2 and 3 output Y
  for (genvar a = 0; a < 2; a++) begin : g_half
    assign half[a] = right[a] ? ROUND_W'(1) <<< (amount[a] - 1'b1) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      right_r  <= right;
      amount_r <= amount;
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          round_re_r[f][i] <= ROUND_W'($signed(i_acc_re[f][i])) + half[f/2];
          round_im_r[f][i] <= ROUND_W'($signed(i_acc_im[f][i])) + half[f/2];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        delta_re_r[f][i] <= scale(round_re_r[f][i], right_r[f/2], amount_r[f/2]);
        delta_im_r[f][i] <= scale(round_im_r[f][i], right_r[f/2], amount_r[f/2]);
      end
    end
  end

  // The leak is taken from the accumulator as it stands the cycle before the add.
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        adj_re_r[f][i] <= ADJ_W'($signed(
            delta_re_r[f][i]
        )) - leak(
            acc_re_r[f][i], i_ctrl.leak_shift
        );
        adj_im_r[f][i] <= ADJ_W'($signed(
            delta_im_r[f][i]
        )) - leak(
            acc_im_r[f][i], i_ctrl.leak_shift
        );
      end
    end
  end

  acc_set_t sum_re;
  acc_set_t sum_im;

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        sum_re[f][i] =
            sat_acc((ADJ_W + 1)'($signed(acc_re_r[f][i])) + (ADJ_W + 1)'($signed(adj_re_r[f][i])));
        sum_im[f][i] =
            sat_acc((ADJ_W + 1)'($signed(acc_im_r[f][i])) + (ADJ_W + 1)'($signed(adj_im_r[f][i])));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded taps for the filter and the tap tests
  // ---------------------------------------------------------------------------
  tap_set_t taps_r;

  function automatic logic signed [TAP_W-1:0] round_tap(input acc_t value);
    logic signed [A_W:0] rounded;
    rounded = (A_W + 1)'(value) + (A_W + 1)'(1 <<< (FRAC - 1));
    if ((rounded >>> FRAC) > (A_W + 1)'((1 <<< (TAP_W - 1)) - 1))
      return TAP_W'((1 <<< (TAP_W - 1)) - 1);
    return TAP_W'(rounded >>> FRAC);
  endfunction

  // ---------------------------------------------------------------------------
  // Centering and singularity tests on the rounded taps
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
  // Next accumulator set
  // ---------------------------------------------------------------------------
  acc_set_t start;
  acc_set_t mask;
  acc_set_t shift_older_re;
  acc_set_t shift_older_im;
  acc_set_t shift_newer_re;
  acc_set_t shift_newer_im;
  acc_set_t rebuilt_re;
  acc_set_t rebuilt_im;
  logic     move_older;
  logic     move_newer;
  logic     rebuild;

  // The start is a low-pass rather than a spike, because the part of a spike above
  // the signal band is driven only by noise.
  always_comb begin
    start = '0;
    for (int k = 0; k < START_LEN; k++) begin
      start[FILT_XX][CENTRE-START_LEN/2+k] = acc_t'(START_TAPS[k]) <<< FRAC;
      start[FILT_YY][CENTRE-START_LEN/2+k] = acc_t'(START_TAPS[k]) <<< FRAC;
    end
  end

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        mask[f][i] = (i - CENTRE <= int'(half_taps_r[UPD_STAGES-1])) &&
                     (CENTRE - i <= int'(half_taps_r[UPD_STAGES-1])) ?
                     '1 : '0;
      end
    end
  end

  // late taps move towards tap 0 and c decreases, early taps the other way
  always_comb begin
    shift_older_re = '0;
    shift_older_im = '0;
    shift_newer_re = '0;
    shift_newer_im = '0;
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS - 2; i++) begin
        shift_older_re[f][i]   = acc_re_r[f][i+2];
        shift_older_im[f][i]   = acc_im_r[f][i+2];
        shift_newer_re[f][i+2] = acc_re_r[f][i];
        shift_newer_im[f][i+2] = acc_im_r[f][i];
      end
    end
  end

  // X takes its update, and Y is rebuilt from the X accumulators before it.
  always_comb begin
    rebuilt_re = sum_re;
    rebuilt_im = sum_im;
    for (int i = 0; i < MAX_TAPS; i++) begin
      rebuilt_re[FILT_YY][i] = acc_re_r[FILT_XX][MAX_TAPS-1-i];
      rebuilt_im[FILT_YY][i] = neg_acc(acc_im_r[FILT_XX][MAX_TAPS-1-i]);
      rebuilt_re[FILT_YX][i] = neg_acc(acc_re_r[FILT_XY][MAX_TAPS-1-i]);
      rebuilt_im[FILT_YX][i] = acc_im_r[FILT_XY][MAX_TAPS-1-i];
    end
  end

  // A rebuilt Y output needs a few blocks to settle before its DC response means anything.
  // The test also waits out a recovery, because a rebuild would start the recovery again and
  // hold error_power at full scale, for good where sing_shift flags even a separated pair.
  logic [$clog2(SING_HOLDOFF+1)-1:0] sing_holdoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit) sing_holdoff_r <= '0;
    else if (i_recovering || (finish && rebuild))
      sing_holdoff_r <= ($clog2(SING_HOLDOFF + 1))'(SING_HOLDOFF);
    else if (finish && sing_holdoff_r != '0) sing_holdoff_r <= sing_holdoff_r - 1'b1;
  end

  // The tests lag the taps by TEST_LAT cycles. That is harmless after an ordinary update, but
  // after a move or a rebuild the old result would ask for the same change again.
  logic        [$clog2(TEST_LAT+1)-1:0] test_wait_r;
  logic                                 tests_ready;
  logic signed [          OFFSET_W-1:0] offset_r;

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

  logic acc_load_r;
  logic update_r;
  logic sing_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r   <= start;
      acc_im_r   <= '0;
      offset_r   <= '0;
      acc_load_r <= 1'b0;
    end else if (i_reinit) begin
      acc_re_r   <= start;
      acc_im_r   <= '0;
      offset_r   <= '0;
      acc_load_r <= 1'b1;
    end else if (finish) begin
      acc_load_r <= 1'b1;
      if (move_older) begin
        acc_re_r <= shift_older_re & mask;
        acc_im_r <= shift_older_im & mask;
        offset_r <= offset_r - 1'b1;
      end else if (move_newer) begin
        acc_re_r <= shift_newer_re & mask;
        acc_im_r <= shift_newer_im & mask;
        offset_r <= offset_r + 1'b1;
      end else if (rebuild) begin
        acc_re_r <= rebuilt_re & mask;
        acc_im_r <= rebuilt_im & mask;
      end else begin
        acc_re_r <= sum_re & mask;
        acc_im_r <= sum_im & mask;
      end
    end else begin
      acc_load_r <= 1'b0;
    end
  end

  // The filter takes the rounded accumulators straight from the register, so a load follows
  // its add by one cycle. The tap tests read them through one more register.
  tap_set_t taps_round;

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        taps_round[f][i].re = round_tap(acc_re_r[f][i]);
        taps_round[f][i].im = round_tap(acc_im_r[f][i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          taps_r[f][i].re <= round_tap(start[f][i]);
          taps_r[f][i].im <= '0;
        end
      end
    end else begin
      taps_r <= taps_round;
    end
  end

  // update and sing_event pulse with the load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r     <= 1'b0;
      sing_event_r <= 1'b0;
    end else begin
      update_r     <= finish;
      sing_event_r <= finish && rebuild;
    end
  end

  assign o_taps        = taps_round;
  assign o_tap_load    = acc_load_r;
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

  // The first update after a mode change comes from a block of the new mode only.
  a_fresh_after_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_change |=> !finish [* FLUSH]);

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_offset >= -OFFSET_W'(S) && o_offset <= OFFSET_W'(S));

  a_no_rebuild_recovering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_recovering |-> !(finish && rebuild));

endmodule
