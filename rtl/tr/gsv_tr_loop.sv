// =============================================================================
// gsv_tr_loop.sv : PI timing loop and clock-frequency preload
// =============================================================================

module gsv_tr_loop
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12,
    parameter int DET_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // detector gain is read by the detector
    input  tr_ctrl_t                  i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_err_valid,
    input  logic signed [ANGLE_W-1:0] i_err,
    input  logic                      i_det_valid,
    input  logic signed [  DET_W-1:0] i_det_re,
    input  logic signed [  DET_W-1:0] i_det_im,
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
  localparam int LOG_BLOCK = $clog2(BLOCK_BEATS);
  localparam int KI_BASE = 4;
  localparam int EXTRA = 16;
  localparam int INTEG_W = WIDE_W + EXTRA;
  localparam int SUM_W = DET_W + LOG_BLOCK + 1;
  localparam int PROD_W = 2 * DET_W + 2;
  localparam int RSUM_W = PROD_W + 9;
  localparam int FREQ_ANGLE_W = 16;
  localparam int LOCK_LOG = 6;
  localparam int LOCK_SUM_W = ANGLE_W + LOCK_LOG;

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef logic signed [PROD_W-1:0] prod_t;

  typedef logic signed [INTEG_W-1:0] integ_t;

  localparam wide_t DELTA_LIM = wide_t'(1) <<< (FRAC_W - 3 - LOG_2P);
  localparam integ_t INTEG_LIM = integ_t'(DELTA_LIM) <<< EXTRA;
  localparam wide_t CORR_LIM = wide_t'(1) <<< (FRAC_W - 2);

  function automatic wide_t clamp(wide_t value, wide_t limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction



  // ---------------------------------------------------------------------------
  // Frequency measurement state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MEAS_IDLE  = 2'd0,
    MEAS_RUN   = 2'd1,
    MEAS_ANGLE = 2'd2
  } meas_state_e;

  meas_state_e meas_state_r;
  logic        measuring;

  assign measuring = meas_state_r != MEAS_IDLE;

  // ---------------------------------------------------------------------------
  // PI loop, one update per detector output
  // ---------------------------------------------------------------------------
  // The integral path keeps EXTRA bits below the delta LSB, because the
  // per-update step is far smaller than one LSB at the usual ki_shift.
  logic   track;
  wide_t  err_wide;
  integ_t err_fine;
  wide_t  prop_r;
  integ_t step_r;
  integ_t step_hi_r;
  integ_t step_lo_r;
  logic   update_r;
  integ_t integ_r;
  wide_t  delta_r;
  wide_t  preload;
  logic   preload_valid;

  assign track    = i_err_valid && i_ctrl.loop_en && !i_ctrl.hold && !measuring;
  assign err_wide = wide_t'(i_err) <<< (FRAC_W - ANGLE_W);
  assign err_fine = integ_t'(i_err) <<< (FRAC_W - ANGLE_W + EXTRA);

  // A shift of at least one keeps |c| within CORR_LIM without a clamp
  logic   [3:0] kp_eff;
  integ_t       step;

  assign kp_eff = (i_ctrl.kp_shift == '0) ? 4'd1 : i_ctrl.kp_shift;
  assign step   = err_fine >>> (int'(i_ctrl.ki_shift) + KI_BASE + LOG_2P);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r  <= 1'b0;
      prop_r    <= '0;
      step_r    <= '0;
      step_hi_r <= INTEG_LIM;
      step_lo_r <= -INTEG_LIM;
    end else begin
      update_r  <= track;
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

  assign delta_r      = wide_t'(integ_r >>> EXTRA);

  assign o_delta      = DELTA_W'(delta_r);
  assign o_corr_valid = update_r;
  assign o_corr       = CORR_W'(prop_r);

  // ---------------------------------------------------------------------------
  // Determinant rotation over blocks
  // ---------------------------------------------------------------------------
  // Each block holds NNEW samples, so a rotation of r turns per block is a
  // clock offset of r / NNEW, which the preload takes off delta.
  logic        [LOG_BLOCK:0] beat_r;
  logic        [        7:0] block_r;
  logic                      first_r;
  logic signed [  SUM_W-1:0] sum_re_r;
  logic signed [  SUM_W-1:0] sum_im_r;
  logic signed [  DET_W-1:0] cur_re_r;
  logic signed [  DET_W-1:0] cur_im_r;
  logic signed [  DET_W-1:0] prev_re_r;
  logic signed [  DET_W-1:0] prev_im_r;
  logic                      block_end;
  logic                      block_done_r;
  logic                      prod_valid_r;
  prod_t       [        3:0] prod_r;
  logic signed [ RSUM_W-1:0] pair_re_r;
  logic signed [ RSUM_W-1:0] pair_im_r;
  logic                      pair_valid_r;
  logic                      last_pair_r;
  logic signed [ RSUM_W-1:0] rot_re_r;
  logic signed [ RSUM_W-1:0] rot_im_r;
  logic                      last_r;
  logic                      last_prod_r;
  logic                      rot_done_r;
  logic        [        7:0] blocks;

  assign blocks    = (i_ctrl.freq_blocks == '0) ? 8'd1 : i_ctrl.freq_blocks;
  assign block_end = i_det_valid && !i_ctrl.hold && (beat_r == (LOG_BLOCK + 1)'(BLOCK_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_state_r <= MEAS_IDLE;
      beat_r       <= '0;
      block_r      <= '0;
      first_r      <= 1'b1;
      sum_re_r     <= '0;
      sum_im_r     <= '0;
      block_done_r <= 1'b0;
      last_r       <= 1'b0;
    end else begin
      block_done_r <= 1'b0;
      case (meas_state_r)
        MEAS_IDLE: begin
          if (i_ctrl.freq_est && !i_ctrl.hold) begin
            meas_state_r <= MEAS_RUN;
            beat_r       <= '0;
            block_r      <= '0;
            first_r      <= 1'b1;
            sum_re_r     <= '0;
            sum_im_r     <= '0;
            last_r       <= 1'b0;
          end
        end
        MEAS_RUN: begin
          if (i_det_valid && !i_ctrl.hold) begin
            if (block_end) begin
              beat_r       <= '0;
              sum_re_r     <= '0;
              sum_im_r     <= '0;
              first_r      <= 1'b0;
              block_done_r <= !first_r;
              if (!first_r) block_r <= block_r + 8'd1;
              if (!first_r && block_r + 8'd1 == blocks) begin
                last_r       <= 1'b1;
                meas_state_r <= MEAS_ANGLE;
              end
            end else begin
              beat_r   <= beat_r + 1'b1;
              sum_re_r <= sum_re_r + SUM_W'(i_det_re);
              sum_im_r <= sum_im_r + SUM_W'(i_det_im);
            end
          end
        end
        default: begin
          last_r <= 1'b0;
          if (preload_valid) meas_state_r <= MEAS_IDLE;
        end
      endcase
    end
  end

  // Block mean, then the product with the previous block's conjugate
  logic signed [SUM_W-1:0] sum_re_last;
  logic signed [SUM_W-1:0] sum_im_last;

  assign sum_re_last = sum_re_r + SUM_W'(i_det_re);
  assign sum_im_last = sum_im_r + SUM_W'(i_det_im);

  always_ff @(posedge i_clk) begin
    if (block_end && meas_state_r == MEAS_RUN) begin
      cur_re_r  <= DET_W'(sum_re_last >>> LOG_BLOCK);
      cur_im_r  <= DET_W'(sum_im_last >>> LOG_BLOCK);
      prev_re_r <= cur_re_r;
      prev_im_r <= cur_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_re_r <= RSUM_W'(prod_r[0]) + RSUM_W'(prod_r[1]);
    pair_im_r <= RSUM_W'(prod_r[2]) - RSUM_W'(prod_r[3]);
  end

  always_ff @(posedge i_clk) begin
    prod_r[0] <= PROD_W'(cur_re_r) * PROD_W'(prev_re_r);
    prod_r[1] <= PROD_W'(cur_im_r) * PROD_W'(prev_im_r);
    prod_r[2] <= PROD_W'(cur_im_r) * PROD_W'(prev_re_r);
    prod_r[3] <= PROD_W'(cur_re_r) * PROD_W'(prev_im_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      last_prod_r  <= 1'b0;
      pair_valid_r <= 1'b0;
      last_pair_r  <= 1'b0;
      rot_done_r   <= 1'b0;
      rot_re_r     <= '0;
      rot_im_r     <= '0;
    end else begin
      prod_valid_r <= block_done_r;
      last_prod_r  <= block_done_r && last_r;
      pair_valid_r <= prod_valid_r;
      last_pair_r  <= last_prod_r;
      rot_done_r   <= last_pair_r;
      if (meas_state_r == MEAS_IDLE) begin
        rot_re_r <= '0;
        rot_im_r <= '0;
      end else if (pair_valid_r) begin
        rot_re_r <= rot_re_r + pair_re_r;
        rot_im_r <= rot_im_r + pair_im_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation angle
  // ---------------------------------------------------------------------------
  localparam int ROT_SH_W = $clog2(RSUM_W);

  logic        [    ROT_SH_W-1:0] rot_sh;
  logic        [    ROT_SH_W-1:0] rot_sh_r;
  logic                           norm_valid_r;
  logic                           angle_in_valid_r;
  logic signed [       DET_W-1:0] rot_n_re_r;
  logic signed [       DET_W-1:0] rot_n_im_r;
  logic                           angle_valid;
  logic signed [FREQ_ANGLE_W-1:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */  // magnitude is not needed
  logic        [       DET_W-1:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [RSUM_W-1:0] spread;
    spread = (rot_re_r ^ (rot_re_r << 1)) | (rot_im_r ^ (rot_im_r << 1));
    rot_sh = '0;
    for (int b = 0; b < RSUM_W; b++) begin
      if (spread[b] && b > DET_W - 1) rot_sh = ROT_SH_W'(b - (DET_W - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r     <= 1'b0;
      angle_in_valid_r <= 1'b0;
    end else begin
      norm_valid_r     <= rot_done_r;
      angle_in_valid_r <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rot_done_r) rot_sh_r <= rot_sh;
    if (norm_valid_r) begin
      rot_n_re_r <= DET_W'(rot_re_r >>> rot_sh_r);
      rot_n_im_r <= DET_W'(rot_im_r >>> rot_sh_r);
    end
  end

  gsv_cordic #(
      .IN_W   (DET_W),
      .ANGLE_W(FREQ_ANGLE_W),
      .MAG_W  (DET_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(angle_in_valid_r),
      .i_re   (rot_n_re_r),
      .i_im   (rot_n_im_r),
      .o_valid(angle_valid),
      .o_angle(angle),
      .o_mag  (angle_mag)
  );

  // Angle in 2^-16 turns per NNEW samples, delta in 2^-FRAC_W per sample
  localparam int NNEW_LOG = $clog2(NNEW);
  localparam int ANGLE_SHIFT = FRAC_W - NNEW_LOG - FREQ_ANGLE_W;

  wide_t preload_step;

  if (ANGLE_SHIFT >= 0) begin : g_up
    assign preload_step = wide_t'(angle) <<< ANGLE_SHIFT;
  end else begin : g_down
    assign preload_step = wide_t'(angle) >>> (-ANGLE_SHIFT);
  end

  wide_t preload_raw_r;
  logic  preload_raw_valid_r;
  wide_t preload_r;
  logic  preload_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preload_raw_valid_r <= 1'b0;
      preload_valid_r     <= 1'b0;
    end else begin
      preload_raw_valid_r <= angle_valid && meas_state_r == MEAS_ANGLE;
      preload_valid_r     <= preload_raw_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    preload_raw_r <= delta_r - preload_step;
    preload_r     <= clamp(preload_raw_r, DELTA_LIM);
  end

  assign preload_valid = preload_valid_r;
  assign preload       = preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_freq_done <= 1'b0;
    else o_freq_done <= preload_valid;
  end

  // ---------------------------------------------------------------------------
  // Lock: mean |error| over 2^LOCK_LOG updates
  // ---------------------------------------------------------------------------
  localparam logic [LOCK_SUM_W-1:0] LOCK_ON = LOCK_SUM_W'(1) << (ANGLE_W - 4 + LOCK_LOG);
  localparam logic [LOCK_SUM_W-1:0] LOCK_OFF = LOCK_SUM_W'(1) << (ANGLE_W - 3 + LOCK_LOG);

  logic [LOCK_LOG-1:0]   lock_count_r;
  logic [LOCK_SUM_W-1:0] lock_sum_r;
  logic [ANGLE_W-1:0]    err_abs;

  assign err_abs = i_err[ANGLE_W-1] ? ANGLE_W'(-i_err) : ANGLE_W'(i_err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_count_r <= '0;
      lock_sum_r   <= '0;
      o_locked     <= 1'b0;
    end else if (!i_ctrl.loop_en || measuring) begin
      lock_count_r <= '0;
      lock_sum_r   <= '0;
      o_locked     <= 1'b0;
    end else if (track) begin
      lock_count_r <= lock_count_r + 1'b1;
      if (lock_count_r == '1) begin
        lock_sum_r <= '0;
        if (lock_sum_r + LOCK_SUM_W'(err_abs) < LOCK_ON) o_locked <= 1'b1;
        else if (lock_sum_r + LOCK_SUM_W'(err_abs) > LOCK_OFF) o_locked <= 1'b0;
      end else begin
        lock_sum_r <= lock_sum_r + LOCK_SUM_W'(err_abs);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_delta_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    delta_r <= DELTA_LIM && delta_r >= -DELTA_LIM);
  a_corr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_corr_valid |-> (prop_r <= CORR_LIM && prop_r >= -CORR_LIM));
  a_integ_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    integ_r <= INTEG_LIM && integ_r >= -INTEG_LIM);
  a_corr_follows_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_valid |-> $past(track));
  a_no_track_while_measuring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) measuring |-> !track);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_done |=> !o_freq_done);
  a_hold_freezes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.hold && $past(
      i_ctrl.hold
  ) && !preload_valid) |=> $stable(
      integ_r
  ));

endmodule
