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
  localparam int LOG_BLOCK = $clog2(BLOCK_BEATS);
  localparam int KI_BASE = 4;
  localparam int EXTRA = 16;
  localparam int INTEG_W = WIDE_W + EXTRA;
  localparam int SUM_W = DET_W + LOG_BLOCK + 1;
  localparam int PROD_W = 2 * DET_W + 2;
  localparam int RSUM_W = PROD_W + 9;
  localparam int FREQ_ANGLE_W = 16;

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
  logic        settling;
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

  assign track = i_err_valid && i_ctrl.loop_en && !i_ctrl.hold && !measuring && !settling;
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

  assign delta_r = wide_t'(integ_r >>> EXTRA);
  assign o_delta = DELTA_W'(delta_r);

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
  logic                      jump_done;
  logic                      last_block_next;

  assign blocks = (i_ctrl.freq_blocks == '0) ? 8'd1 : i_ctrl.freq_blocks;
  assign block_end = i_det_valid && !i_ctrl.hold && (beat_r == (LOG_BLOCK + 1)'(BLOCK_BEATS - 1));
  assign last_block_next = meas_state_r == MEAS_RUN && !first_r && block_r + 8'd1 == blocks;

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
          if (jump_done) meas_state_r <= MEAS_IDLE;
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

  // Trace of the block, for the symbol half of the phase
  logic signed [SUM_W-1:0] trace_sum_re_r;
  logic signed [SUM_W-1:0] trace_sum_im_r;
  logic signed [DET_W-1:0] trace_re_r;
  logic signed [DET_W-1:0] trace_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_sum_re_r <= '0;
      trace_sum_im_r <= '0;
    end else if (meas_state_r != MEAS_RUN || block_end) begin
      trace_sum_re_r <= '0;
      trace_sum_im_r <= '0;
    end else if (i_det_valid && !i_ctrl.hold) begin
      trace_sum_re_r <= trace_sum_re_r + SUM_W'(i_trace_re);
      trace_sum_im_r <= trace_sum_im_r + SUM_W'(i_trace_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end && meas_state_r == MEAS_RUN) begin
      trace_re_r <= DET_W'((trace_sum_re_r + SUM_W'(i_trace_re)) >>> LOG_BLOCK);
      trace_im_r <= DET_W'((trace_sum_im_r + SUM_W'(i_trace_im)) >>> LOG_BLOCK);
    end
  end

  // ---------------------------------------------------------------------------
  // Angles of the rotation, the last block and its trace
  // ---------------------------------------------------------------------------
  // One CORDIC takes the three vectors on successive cycles, so the three
  // angles leave it on successive cycles too.
  localparam int ROT_SH_W = $clog2(RSUM_W);

  logic        [    ROT_SH_W-1:0] rot_sh;
  logic        [    ROT_SH_W-1:0] rot_sh_r;
  logic        [             2:0] feed_r;
  logic                           feed_last_r;
  logic signed [       DET_W-1:0] rot_n_re_r;
  logic signed [       DET_W-1:0] rot_n_im_r;
  logic                           cordic_in_valid;
  logic signed [       DET_W-1:0] cordic_in_re;
  logic signed [       DET_W-1:0] cordic_in_im;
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

  // feed_r: 0 normalize the rotation, 1 rotation, 2 block, then the trace
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) feed_r <= '0;
    else feed_r <= {feed_r[1:0], rot_done_r};
  end

  always_ff @(posedge i_clk) begin
    if (rot_done_r) rot_sh_r <= rot_sh;
    if (feed_r[0]) begin
      rot_n_re_r <= DET_W'(rot_re_r >>> rot_sh_r);
      rot_n_im_r <= DET_W'(rot_im_r >>> rot_sh_r);
    end
  end

  always_comb begin
    cordic_in_valid = |feed_r[2:1] || feed_last_r;
    cordic_in_re    = rot_n_re_r;
    cordic_in_im    = rot_n_im_r;
    if (feed_r[2]) begin
      cordic_in_re = cur_re_r;
      cordic_in_im = cur_im_r;
    end else if (feed_last_r) begin
      cordic_in_re = trace_re_r;
      cordic_in_im = trace_im_r;
    end
  end

  gsv_cordic #(
      .IN_W   (DET_W),
      .ANGLE_W(FREQ_ANGLE_W),
      .MAG_W  (DET_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_re   (cordic_in_re),
      .i_im   (cordic_in_im),
      .o_valid(angle_valid),
      .o_angle(angle),
      .o_mag  (angle_mag)
  );

  // ---------------------------------------------------------------------------
  // Delta preload and phase jump
  // ---------------------------------------------------------------------------
  // Phases below are in 2^-16 T/2 samples over 17 bits, so they wrap modulo
  // one symbol. The block phase is the determinant angle, moved by one T/2
  // sample towards the trace angle when they differ by more than half a
  // sample, so that sample 0 of a symbol is the T/2 phase of higher power.
  // The rotation then carries that phase forward to the first beat spaced by
  // the new delta, which is one beat ahead of the first beat the jump moves.
  // resolved_r and now_phase_r hold the phase negated, which is the jump.
  localparam int PHASE_W = FREQ_ANGLE_W + 1;
  localparam int NNEW_LOG = $clog2(NNEW);
  localparam int ANGLE_SHIFT = FRAC_W - NNEW_LOG - FREQ_ANGLE_W;
  localparam int JUMP_LAT = 30;
  localparam int AGE_HALF = 2 * (JUMP_LAT + CORR_LAT - 1 + DET_AGE) + BLOCK_BEATS + WIN - 2;
  localparam int AGE_W = $clog2(AGE_HALF + 1) + 1;
  localparam int AGE_PROD_W = FREQ_ANGLE_W + AGE_W;

  typedef logic signed [PHASE_W-1:0] phase_t;

  localparam phase_t HALF_SAMPLE = phase_t'(1) <<< (FREQ_ANGLE_W - 1);
  localparam phase_t ONE_SAMPLE = phase_t'(1) <<< FREQ_ANGLE_W;

  logic        [             2:0] angle_index_r;
  logic signed [FREQ_ANGLE_W-1:0] rot_angle_r;
  phase_t                         block_phase_r;
  phase_t                         trace_phase_r;
  logic        [             3:0] jump_pipe_r;
  logic signed [  AGE_PROD_W-1:0] age_prod_r;
  phase_t                         half_diff_r;
  phase_t                         resolved_r;
  phase_t                         now_phase_r;
  wide_t                          preload_step;
  wide_t                          preload_raw_r;
  wide_t                          preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) feed_last_r <= 1'b0;
    else feed_last_r <= feed_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_index_r <= '0;
    end else if (meas_state_r != MEAS_ANGLE) begin
      angle_index_r <= '0;
    end else if (angle_valid) begin
      angle_index_r <= angle_index_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (angle_valid && angle_index_r == 3'd0) rot_angle_r <= angle;
    if (angle_valid && angle_index_r == 3'd1) block_phase_r <= phase_t'(angle);
    if (angle_valid && angle_index_r == 3'd2) trace_phase_r <= phase_t'(angle) <<< 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) jump_pipe_r <= '0;
    else jump_pipe_r <= {jump_pipe_r[2:0], angle_valid && angle_index_r == 3'd2};
  end

  always_ff @(posedge i_clk) begin
    age_prod_r  <= AGE_PROD_W'(rot_angle_r) * AGE_PROD_W'(AGE_HALF);
    half_diff_r <= trace_phase_r - block_phase_r;
    if (half_diff_r >= HALF_SAMPLE) resolved_r <= -ONE_SAMPLE - block_phase_r;
    else if (half_diff_r < -HALF_SAMPLE) resolved_r <= ONE_SAMPLE - block_phase_r;
    else resolved_r <= -block_phase_r;
    now_phase_r <= resolved_r - phase_t'(age_prod_r >>> (LOG_BLOCK + 1));
  end

  // Rotation in 2^-16 turns per NNEW samples, delta in 2^-FRAC_W per sample
  if (ANGLE_SHIFT >= 0) begin : g_up
    assign preload_step = wide_t'(rot_angle_r) <<< ANGLE_SHIFT;
  end else begin : g_down
    assign preload_step = wide_t'(rot_angle_r) >>> (-ANGLE_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    preload_raw_r <= delta_r - preload_step;
    preload_r     <= clamp(preload_raw_r, DELTA_LIM);
  end

  assign preload_valid = jump_pipe_r[3];
  assign preload       = preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_freq_done <= 1'b0;
    else o_freq_done <= preload_valid;
  end

  // ---------------------------------------------------------------------------
  // Jump in steps of at most a quarter sample, then wait out the loop delay
  // ---------------------------------------------------------------------------
  // The first step is issued in the cycle that loads delta, so both reach the
  // same beat. Errors of beats that the jump has not reached are dropped.
  localparam int BLANK = CORR_LAT + WIN + DET_AGE + ANGLE_W + 1;
  localparam int BLANK_W = $clog2(BLANK + 1);

  typedef enum logic [1:0] {
    JUMP_IDLE  = 2'd0,
    JUMP_SLEW  = 2'd1,
    JUMP_BLANK = 2'd2
  } jump_state_e;

  jump_state_e               jump_state_r;
  wide_t                     rest_r;
  wide_t                     first_jump;
  logic                      slew_valid_r;
  wide_t                     slew_step_r;
  logic        [BLANK_W-1:0] blank_r;

  // Step and remainder from two adds side by side, not a clamp then a subtract
  typedef struct packed {
    wide_t step;
    wide_t rest;
  } split_t;

  function automatic split_t split(wide_t value);
    wide_t  over;
    wide_t  under;
    split_t out;
    over  = value - CORR_LIM;
    under = value + CORR_LIM;
    if (!over[WIDE_W-1] && over != '0) out = '{step: CORR_LIM, rest: over};
    else if (under[WIDE_W-1]) out = '{step: -CORR_LIM, rest: under};
    else out = '{step: value, rest: '0};
    return out;
  endfunction

  split_t first_split;
  split_t rest_split;

  assign first_jump = wide_t'(now_phase_r) <<< (FRAC_W - FREQ_ANGLE_W);
  assign first_split = split(first_jump);
  assign rest_split = split(rest_r);
  assign settling = jump_state_r != JUMP_IDLE;
  assign jump_done = jump_state_r == JUMP_BLANK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_state_r <= JUMP_IDLE;
      rest_r       <= '0;
      slew_valid_r <= 1'b0;
      slew_step_r  <= '0;
      blank_r      <= '0;
    end else begin
      slew_valid_r <= 1'b0;
      case (jump_state_r)
        JUMP_IDLE: begin
          if (preload_valid) begin
            jump_state_r <= JUMP_SLEW;
            rest_r       <= first_split.rest;
            slew_valid_r <= 1'b1;
            slew_step_r  <= first_split.step;
          end
        end
        JUMP_SLEW: begin
          blank_r <= BLANK_W'(BLANK);
          if (rest_r == '0) begin
            jump_state_r <= JUMP_BLANK;
          end else if (i_err_valid && !i_ctrl.hold) begin
            rest_r       <= rest_split.rest;
            slew_valid_r <= 1'b1;
            slew_step_r  <= rest_split.step;
          end
        end
        default: begin
          if (i_err_valid) blank_r <= blank_r - 1'b1;
          if (blank_r == '0 || (i_err_valid && blank_r == BLANK_W'(1))) jump_state_r <= JUMP_IDLE;
        end
      endcase
    end
  end

  assign o_corr_valid = update_r || slew_valid_r;
  assign o_corr       = CORR_W'(slew_valid_r ? slew_step_r : prop_r);

  // ---------------------------------------------------------------------------
  // Lock: bias and spread of the error over blocks of NNEW samples
  // ---------------------------------------------------------------------------
  // LOCKED sets after a run of blocks in which both the mean error and the
  // mean magnitude of the error are small and the mean has moved little
  // since the block before, and clears after two blocks in a row in which
  // either is large. A loop that slips cycles passes the first two tests in
  // some blocks but moves its mean by more than DRIFT_ON per block. A loop
  // closed on an unmeasured offset just beyond the hold range of the
  // proportional path passes zero error slowly once per slip, so without a
  // frequency preload since LOOP_EN rose the run must be OPEN_BLOCKS long.
  localparam int LOCK_BLOCKS = 2;
  localparam int OPEN_BLOCKS = 8;
  localparam int RUN_W = $clog2(OPEN_BLOCKS + 1);
  localparam int LOCK_SUM_W = ANGLE_W + LOG_BLOCK + 1;
  localparam int BIAS_ON = 1 << (ANGLE_W - 3 + LOG_BLOCK);
  localparam int BIAS_OFF = 3 << (ANGLE_W - 4 + LOG_BLOCK);
  localparam int SPREAD_ON = 1 << (ANGLE_W - 3 + LOG_BLOCK);
  localparam int SPREAD_OFF = 3 << (ANGLE_W - 4 + LOG_BLOCK);
  localparam int DRIFT_ON = 3 << (ANGLE_W - 5 + LOG_BLOCK);

  typedef logic signed [LOCK_SUM_W:0] lock_sum_t;

  logic                         lock_track_r;
  logic        [   ANGLE_W-1:0] err_abs;
  logic signed [   ANGLE_W-1:0] err_r;
  logic        [ LOG_BLOCK-1:0] lock_count_r;
  logic        [LOCK_SUM_W-1:0] lock_sum_r;
  lock_sum_t                    bias_sum_r;
  logic                         judge_r;
  logic        [LOCK_SUM_W-1:0] spread_total_r;
  lock_sum_t                    bias_total_r;
  logic        [     RUN_W-1:0] good_r;
  logic        [     RUN_W-1:0] need;
  logic                         measured_r;
  logic                         bad_r;
  logic                         lock_hold;
  logic                         verdict_r;
  logic                         block_good_r;
  logic                         block_bad_r;
  lock_sum_t                    last_bias_r;
  lock_sum_t                    drift_r;
  logic                         steady;

  assign lock_hold = !i_ctrl.loop_en || measuring || settling;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_track_r <= 1'b0;
    end else begin
      lock_track_r <= track;
    end
  end

  always_ff @(posedge i_clk) begin
    err_abs <= i_err[ANGLE_W-1] ? ANGLE_W'(-i_err) : ANGLE_W'(i_err);
    err_r   <= i_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lock_hold) begin
      lock_count_r <= '0;
      lock_sum_r   <= '0;
      bias_sum_r   <= '0;
      judge_r      <= 1'b0;
    end else begin
      judge_r <= 1'b0;
      if (lock_track_r) begin
        lock_count_r <= lock_count_r + 1'b1;
        if (lock_count_r == '1) begin
          spread_total_r <= lock_sum_r + LOCK_SUM_W'(err_abs);
          bias_total_r   <= bias_sum_r + lock_sum_t'(err_r);
          judge_r        <= 1'b1;
          lock_sum_r     <= '0;
          bias_sum_r     <= '0;
        end else begin
          lock_sum_r <= lock_sum_r + LOCK_SUM_W'(err_abs);
          bias_sum_r <= bias_sum_r + lock_sum_t'(err_r);
        end
      end
    end
  end

  logic block_good;
  logic block_bad;

  assign block_good = spread_total_r < LOCK_SUM_W'(SPREAD_ON) &&
      bias_total_r < lock_sum_t'(BIAS_ON) && bias_total_r > -lock_sum_t'(BIAS_ON);
  assign block_bad = spread_total_r > LOCK_SUM_W'(SPREAD_OFF) ||
      bias_total_r > lock_sum_t'(BIAS_OFF) || bias_total_r < -lock_sum_t'(BIAS_OFF);
  assign steady = drift_r < lock_sum_t'(DRIFT_ON) && drift_r > -lock_sum_t'(DRIFT_ON);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lock_hold) begin
      verdict_r <= 1'b0;
    end else begin
      verdict_r <= judge_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (judge_r) begin
      block_good_r <= block_good;
      block_bad_r  <= block_bad;
      drift_r      <= bias_total_r - last_bias_r;
      last_bias_r  <= bias_total_r;
    end
  end

  // A preload counts until the loop is next opened
  logic loop_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_en_r  <= 1'b0;
      measured_r <= 1'b0;
    end else begin
      loop_en_r <= i_ctrl.loop_en;
      if (preload_valid) measured_r <= 1'b1;
      else if (loop_en_r && !i_ctrl.loop_en) measured_r <= 1'b0;
    end
  end

  assign need = measured_r ? RUN_W'(LOCK_BLOCKS) : RUN_W'(OPEN_BLOCKS);

  // The first good block of a run has no drift to meet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lock_hold) begin
      good_r   <= '0;
      bad_r    <= 1'b0;
      o_locked <= 1'b0;
    end else if (verdict_r) begin
      if (!block_good_r) good_r <= '0;
      else if (good_r != '0 && !steady) good_r <= RUN_W'(1);
      else if (good_r != need) good_r <= good_r + 1'b1;
      bad_r <= block_bad_r;
      if (block_good_r && steady && good_r == need - 1'b1) o_locked <= 1'b1;
      else if (block_bad_r && bad_r) o_locked <= 1'b0;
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
    o_corr_valid |-> (wide_t'(o_corr) <= CORR_LIM && wide_t'(o_corr) >= -CORR_LIM));
  a_integ_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    integ_r <= INTEG_LIM && integ_r >= -INTEG_LIM);
  a_corr_follows_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_valid |-> ($past(
      track
  ) || slew_valid_r));
  a_no_track_while_measuring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (measuring || settling) |-> !track);
  a_one_correction_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update_r && slew_valid_r));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_done |=> !o_freq_done);
  a_jump_within_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    preload_valid |-> (first_jump <= (CORR_LIM <<< 2) && first_jump >= -(CORR_LIM <<< 2)));
  a_jump_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (block_end && last_block_next) |-> ##(JUMP_LAT) slew_valid_r);
  a_unlocked_without_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ctrl.loop_en |=> !o_locked);
  a_hold_freezes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.hold && $past(
      i_ctrl.hold
  ) && !preload_valid) |=> $stable(
      integ_r
  ));

endmodule
