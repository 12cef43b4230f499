// =============================================================================
// gsv_tr_loop.sv : PI timing loop, clock-frequency preload and lock
// =============================================================================

module gsv_tr_loop
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12,
    parameter int DET_W = 16,
    parameter int WIN = 4,
    parameter int DET_AGE = 40,
    parameter int CORR_LAT = 3
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // detector gain is read by the detector
    input  tr_ctrl_t                  i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_beat,
    input  logic                      i_err_valid,
    input  logic signed [ANGLE_W-1:0] i_err,
    input  logic                      i_det_valid,
    input  logic signed [  DET_W-1:0] i_det_re,
    input  logic signed [  DET_W-1:0] i_det_im,
    input  logic signed [  DET_W-1:0] i_trace_re,
    input  logic signed [  DET_W-1:0] i_trace_im,
    output logic signed [DELTA_W-1:0] o_delta,
    output logic                      o_corr_valid,
    output logic signed [DELTA_W+2:0] o_corr,
    output logic                      o_freq_done,
    output logic                      o_locked
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FRAC_W = DELTA_W;
  localparam int CORR_W = DELTA_W + 3;
  localparam int WIDE_W = DELTA_W + 4;
  localparam int LOG_2P = $clog2(2 * P);
  localparam int BLOCK_BEATS = NNEW / (2 * P);
  localparam int KI_BASE = 4;
  localparam int EXTRA = 16;
  localparam int INTEG_W = WIDE_W + EXTRA;

  // The age of the measured block when the new delta reaches the output, in
  // half beats, the detector outputs still in flight after the jump, and the
  // determinants after a step that precede the first to hold it in full
  localparam int AGE_CYCLES = JUMP_LAT + CORR_LAT - 1 + DET_AGE;
  localparam int AGE_HALF = 2 * AGE_CYCLES + BLOCK_BEATS + WIN - 2;
  localparam int BLANK = CORR_LAT + WIN + DET_AGE + ANGLE_W + 1;
  localparam int DRAIN = CORR_LAT + DET_AGE + WIN - 2;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [INTEG_W-1:0] integ_t;
  localparam wide_t DELTA_LIM = wide_t'(1) <<< (FRAC_W - 3 - LOG_2P);
  localparam integ_t INTEG_LIM = integ_t'(DELTA_LIM) <<< EXTRA;
  localparam wide_t CORR_LIM = wide_t'(1) <<< (FRAC_W - 2);

  logic                      measuring;
  logic                      settling;
  logic signed [ANGLE_W-1:0] err_used;
  logic                      preloaded;
  logic                      noisy;

  // ---------------------------------------------------------------------------
  // PI loop, one update per detector output
  // ---------------------------------------------------------------------------
  // The integral path keeps EXTRA bits below the delta LSB, because the
  // per-update step is far smaller than one LSB at the usual ki_shift.
  logic                      track;
  logic                      track_used_r;
  wide_t                     err_wide;
  integ_t                    err_fine;
  wide_t                     prop_r;
  integ_t                    step_r;
  integ_t                    step_hi_r;
  integ_t                    step_lo_r;
  logic                      update_r;
  integ_t                    integ_r;
  wide_t                     delta_r;
  wide_t                     preload;
  logic                      preload_valid;
  logic                      freq_load;
  wide_t                     preload_r;
  logic                      trim_load_r;
  wide_t                     trim_value_r;

  assign track = i_err_valid && i_ctrl.loop_en && !i_ctrl.hold && !measuring && !settling;
  assign err_wide = wide_t'(err_used) <<< (FRAC_W - ANGLE_W);
  assign err_fine = integ_t'(err_used) <<< (FRAC_W - ANGLE_W + EXTRA);

  // A shift of at least one keeps |c| within CORR_LIM without a clamp.
  // Once LOCKED is set after a preload on a noisy detector (mean error
  // magnitude over 1/16 T/2 in the last lock block), the proportional gain
  // drops by 2^-KP_GEAR and the integral gain by its square. That keeps the
  // damping and cuts the wander that detector noise drives at large DGD and
  // low SNR. The gear stops at the bandwidth in symbols of the P = 128 build,
  // whose beats are long enough that it needs none. A
  // loop that pulled in without a preload keeps its gains, because its
  // integrator is still settling. After a loss of lock the gains stay up
  // until the next preload, so that a clock step cannot make LOCKED toggle
  // between the two settings.
  localparam int KP_GEAR = (P >= 128) ? 0 : (P >= 64) ? 1 : 2;
  localparam int KI_GEAR = 2 * KP_GEAR;

  logic         geared_r;
  logic         spent_r;
  logic   [4:0] kp_eff;
  logic   [4:0] ki_eff;
  integ_t       step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || freq_load) begin
      geared_r <= 1'b0;
      spent_r  <= 1'b0;
    end else if (geared_r && !o_locked) begin
      geared_r <= 1'b0;
      spent_r  <= 1'b1;
    end else if (o_locked && preloaded && noisy && !spent_r) begin
      geared_r <= 1'b1;
    end
  end

  assign kp_eff = ((i_ctrl.kp_shift == '0) ? 5'd1 : 5'(i_ctrl.kp_shift)) + (geared_r ? 5'(KP_GEAR) : 5'd0);
  assign ki_eff = 5'(i_ctrl.ki_shift) + (geared_r ? 5'(KI_GEAR) : 5'd0);
  assign step = err_fine >>> (int'(ki_eff) + KI_BASE + LOG_2P);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r  <= 1'b0;
      prop_r    <= '0;
      step_r    <= '0;
      step_hi_r <= INTEG_LIM;
      step_lo_r <= -INTEG_LIM;
    end else begin
      update_r  <= track_used_r && !i_ctrl.hold;
      prop_r    <= -(err_wide >>> kp_eff);
      step_r    <= step;
      step_hi_r <= INTEG_LIM + step;
      step_lo_r <= step - INTEG_LIM;
    end
  end

  // Saturation compares against bounds moved by the step, in parallel with the add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integ_r <= '0;
    end else if (preload_valid) begin
      integ_r <= integ_t'(preload) <<< EXTRA;
    end else if (update_r) begin
      if (integ_r > step_hi_r) integ_r <= INTEG_LIM;
      else if (integ_r < step_lo_r) integ_r <= -INTEG_LIM;
      else integ_r <= integ_r - step_r;
    end
  end

  assign delta_r = wide_t'(integ_r >>> EXTRA);
  assign o_delta = DELTA_W'(delta_r);

  // ---------------------------------------------------------------------------
  // Frequency measurement, then the jump and trim
  // ---------------------------------------------------------------------------
  logic                         last_block;
  logic                         start;
  logic signed [FREQ_ANGLE_W:0] jump_phase;
  logic                         slew_valid_r;
  wide_t                        slew_step_r;
  logic                         comp_valid;
  logic signed [   ANGLE_W-1:0] comp_r;

  gsv_tr_freq #(
      .P         (P),
      .DET_W     (DET_W),
      .AGE_HALF  (AGE_HALF),
      .AGE_CYCLES(AGE_CYCLES),
      .DRAIN     (DRAIN)
  ) u_freq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctrl      (i_ctrl),
      .i_beat      (i_beat),
      .i_det_valid (i_det_valid),
      .i_det_re    (i_det_re),
      .i_det_im    (i_det_im),
      .i_trace_re  (i_trace_re),
      .i_trace_im  (i_trace_im),
      .i_delta     (delta_r),
      .i_slew_valid(slew_valid_r),
      .o_start     (start),
      .o_measuring (measuring),
      .o_last_block(last_block),
      .o_freq_load (freq_load),
      .o_preload   (preload_r),
      .o_jump_phase(jump_phase)
  );

  gsv_tr_jump #(
      .P       (P),
      .ANGLE_W (ANGLE_W),
      .WIN     (WIN),
      .AGE_HALF(AGE_HALF),
      .BLANK   (BLANK)
  ) u_jump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hold      (i_ctrl.hold),
      .i_err_valid (i_err_valid),
      .i_err       (i_err),
      .i_delta     (delta_r),
      .i_freq_load (freq_load),
      .i_jump_phase(jump_phase),
      .i_abort     (start),
      .o_settling  (settling),
      .o_slew_valid(slew_valid_r),
      .o_slew_step (slew_step_r),
      .o_trim_load (trim_load_r),
      .o_trim_value(trim_value_r),
      .o_comp_valid(comp_valid),
      .o_comp      (comp_r)
  );

  assign preload_valid = freq_load || trim_load_r;
  assign preload       = trim_load_r ? trim_value_r : preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_freq_done <= 1'b0;
    else o_freq_done <= freq_load;
  end

  // The loop reads the error one cycle late, so that the step is added in a
  // stage of its own ahead of the proportional and integral paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_used_r <= 1'b0;
    else track_used_r <= track;
  end

  always_ff @(posedge i_clk) begin
    err_used <= comp_valid ? i_err + comp_r : i_err;
  end

  assign o_corr_valid = update_r || slew_valid_r;
  assign o_corr       = CORR_W'(slew_valid_r ? slew_step_r : prop_r);

  // ---------------------------------------------------------------------------
  // Lock detection
  // ---------------------------------------------------------------------------
  logic lock_hold;

  assign lock_hold = !i_ctrl.loop_en || start || measuring || settling;

  gsv_tr_lock #(
      .P      (P),
      .ANGLE_W(ANGLE_W)
  ) u_lock (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_track    (track_used_r),
      .i_err      (err_used),
      .i_hold     (lock_hold),
      .i_loop_en  (i_ctrl.loop_en),
      .i_preload  (freq_load),
      .o_locked   (o_locked),
      .o_preloaded(preloaded),
      .o_noisy    (noisy)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_delta_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    delta_r <= DELTA_LIM && delta_r >= -DELTA_LIM);
  a_corr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_corr_valid |-> (wide_t'(o_corr) <= CORR_LIM && wide_t'(o_corr) >= -CORR_LIM));
  a_integ_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    integ_r <= INTEG_LIM && integ_r >= -INTEG_LIM);
  a_corr_follows_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_valid |-> ($past(
      track_used_r
  ) || slew_valid_r));
  a_no_track_while_measuring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (measuring || settling) |-> !track);
  a_one_correction_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update_r && slew_valid_r));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_done |=> !o_freq_done);
  a_jump_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_block ##1 !start [* (JUMP_LAT - 1)] |=> slew_valid_r);
  a_load_when_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freq_load |-> !settling);
  a_gear_only_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) geared_r |-> $past(o_locked));
  a_hold_freezes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.hold && $past(
      i_ctrl.hold
  ) && !preload_valid) |=> $stable(
      integ_r
  ));

endmodule
