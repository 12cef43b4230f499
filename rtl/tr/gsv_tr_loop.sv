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

  meas_state_e               meas_state_r;
  logic                      measuring;
  logic                      settling;
  logic signed [ANGLE_W-1:0] err_used;
  assign measuring = meas_state_r != MEAS_IDLE;

  // ---------------------------------------------------------------------------
  // PI loop, one update per detector output
  // ---------------------------------------------------------------------------
  // The integral path keeps EXTRA bits below the delta LSB, because the
  // per-update step is far smaller than one LSB at the usual ki_shift.
  logic   track;
  logic   track_used_r;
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
  assign err_wide = wide_t'(err_used) <<< (FRAC_W - ANGLE_W);
  assign err_fine = integ_t'(err_used) <<< (FRAC_W - ANGLE_W + EXTRA);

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
  logic                           freq_load;
  logic                           trim_load_r;
  wide_t                          trim_value_r;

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

  assign freq_load     = jump_pipe_r[3];
  assign preload_valid = freq_load || trim_load_r;
  assign preload       = trim_load_r ? trim_value_r : preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_freq_done <= 1'b0;
    else o_freq_done <= freq_load;
  end

  // ---------------------------------------------------------------------------
  // Jump in steps of at most a quarter sample, then wait out the loop delay
  // ---------------------------------------------------------------------------
  // The first step is issued in the cycle that loads delta, so both reach the
  // same beat. Errors of beats that the jump has not reached are dropped.
  localparam int BLANK = CORR_LAT + WIN + DET_AGE + ANGLE_W + 1;
  localparam int BLANK_W = $clog2(BLANK + 1);

  typedef enum logic [2:0] {
    JUMP_IDLE  = 3'd0,
    JUMP_SLEW  = 3'd1,
    JUMP_BLANK = 3'd2,
    JUMP_TRIM  = 3'd3,
    JUMP_STEP  = 3'd4
  } jump_state_e;

  jump_state_e               jump_state_r;
  wide_t                     rest_r;
  wide_t                     first_jump;
  logic                      slew_valid_r;
  wide_t                     slew_step_r;
  logic        [BLANK_W-1:0] blank_r;

  // Trim after the jump, section below
  localparam int TRIM_CNT_W = LOG_BLOCK + 1;
  localparam int TRIM_SUM_W = ANGLE_W + LOG_BLOCK + 1;
  localparam int TRIM_HALF_BEATS = AGE_HALF + BLOCK_BEATS - WIN + 2;
  localparam int AHEAD_BEATS = BLANK + BLOCK_BEATS / 2 + 4;
  localparam longint TRIM_T = longint'(P) * longint'(TRIM_HALF_BEATS);
  localparam longint TRIM_T0 = 5 * longint'(NNEW);
  localparam longint TRIM_AHEAD = 2 * longint'(P) * longint'(AHEAD_BEATS);
  localparam longint TRIM_NORM = TRIM_T * TRIM_T + TRIM_T0 * TRIM_T0;
  localparam int GAIN_W = 16;
  localparam int GAIN_FREQ = int'((longint'(1) <<< (FRAC_W - ANGLE_W + 15)) * TRIM_T / TRIM_NORM);
  localparam int GAIN_STEP = int'((longint'(1) <<< 14) +
                                  (longint'(1) <<< 14) * TRIM_T * TRIM_AHEAD / TRIM_NORM);
  localparam int TRIM_PROD_W = ANGLE_W + GAIN_W;

  typedef logic signed [TRIM_PROD_W-1:0] trim_prod_t;

  logic        [TRIM_CNT_W-1:0] trim_count_r;
  logic signed [TRIM_SUM_W-1:0] trim_sum_r;
  logic        [           1:0] step_phase_r;
  logic signed [   ANGLE_W-1:0] trim_mean_r;
  trim_prod_t                   freq_prod_r;
  trim_prod_t                   step_prod_r;
  wide_t                        trim_raw_r;
  wide_t                        step_raw_r;
  wide_t                        trim_step;
  logic                         trim_step_valid;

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
          if (freq_load) begin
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
        JUMP_BLANK: begin
          if (i_err_valid) blank_r <= blank_r - 1'b1;
          if (blank_r == '0 || (i_err_valid && blank_r == BLANK_W'(1))) jump_state_r <= JUMP_TRIM;
        end
        JUMP_TRIM: begin
          if (i_err_valid && !i_ctrl.hold && trim_count_r == TRIM_CNT_W'(BLOCK_BEATS - 1)) begin
            jump_state_r <= JUMP_STEP;
          end
        end
        default: begin
          if (trim_step_valid) begin
            jump_state_r <= JUMP_IDLE;
            slew_valid_r <= 1'b1;
            slew_step_r  <= trim_step;
          end
        end
      endcase
    end
  end


  // ---------------------------------------------------------------------------
  // Trim after the jump
  // ---------------------------------------------------------------------------
  // The first block of errors after the blank comes from beats that no loop
  // correction has reached yet, so its mean is the phase that the residual
  // clock offset has built up since the measured block, T samples earlier.
  // That phase trims delta by a weight w that balances it against the block
  // measurement, and a single step removes the phase reached by the time the
  // step lands. Errors of beats that the step has not reached carry the step
  // added for BLANK updates, in place of a second blank. The trim matters at
  // large P, where T holds the most samples.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || jump_state_r == JUMP_BLANK) begin
      trim_count_r <= '0;
      trim_sum_r   <= '0;
    end else if (jump_state_r == JUMP_TRIM && i_err_valid && !i_ctrl.hold) begin
      trim_count_r <= trim_count_r + 1'b1;
      trim_sum_r   <= trim_sum_r + TRIM_SUM_W'(i_err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || jump_state_r != JUMP_STEP) step_phase_r <= '0;
    else if (step_phase_r != 2'd3) step_phase_r <= step_phase_r + 2'd1;
  end

  always_ff @(posedge i_clk) begin
    trim_mean_r <= ANGLE_W'(trim_sum_r >>> LOG_BLOCK);
    freq_prod_r <= TRIM_PROD_W'(trim_mean_r) * TRIM_PROD_W'(GAIN_FREQ);
    step_prod_r <= TRIM_PROD_W'(trim_mean_r) * TRIM_PROD_W'(GAIN_STEP);
    trim_raw_r  <= delta_r - wide_t'(freq_prod_r >>> 15);
    step_raw_r  <= -(wide_t'(step_prod_r >>> 14) <<< (FRAC_W - ANGLE_W));
  end

  assign trim_step = clamp(step_raw_r, CORR_LIM);
  assign trim_step_valid = jump_state_r == JUMP_STEP && step_phase_r == 2'd3 && !i_ctrl.hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_load_r <= 1'b0;
    end else begin
      trim_load_r <= trim_step_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trim_step_valid) trim_value_r <= clamp(trim_raw_r, DELTA_LIM);
  end

  // Step carried by the errors of beats it has not reached
  logic        [BLANK_W-1:0] comp_count_r;
  logic signed [ANGLE_W-1:0] comp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_count_r <= '0;
      comp_r       <= '0;
    end else if (trim_step_valid) begin
      comp_count_r <= BLANK_W'(BLANK);
      comp_r       <= ANGLE_W'(trim_step >>> (FRAC_W - ANGLE_W));
    end else if (i_err_valid && comp_count_r != '0) begin
      comp_count_r <= comp_count_r - 1'b1;
    end
  end

  // The loop reads the error one cycle late, so that the step is added in a
  // stage of its own ahead of the proportional and integral paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_used_r <= 1'b0;
    else track_used_r <= track;
  end

  always_ff @(posedge i_clk) begin
    err_used <= (comp_count_r != '0) ? i_err + comp_r : i_err;
  end

  assign o_corr_valid = update_r || slew_valid_r;
  assign o_corr       = CORR_W'(slew_valid_r ? slew_step_r : prop_r);

  // ---------------------------------------------------------------------------
  // Lock detection
  // ---------------------------------------------------------------------------
  logic lock_hold;

  assign lock_hold = !i_ctrl.loop_en || measuring || settling;

  gsv_tr_lock #(
      .P      (P),
      .ANGLE_W(ANGLE_W)
  ) u_lock (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_track  (track_used_r),
      .i_err    (err_used),
      .i_hold   (lock_hold),
      .i_loop_en(i_ctrl.loop_en),
      .i_preload(freq_load),
      .o_locked (o_locked)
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
  a_jump_within_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    freq_load |-> (first_jump <= (CORR_LIM <<< 2) && first_jump >= -(CORR_LIM <<< 2)));
  a_jump_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (block_end && last_block_next) |-> ##(JUMP_LAT) slew_valid_r);
  a_trim_after_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (jump_state_r == JUMP_TRIM && $past(
      jump_state_r
  ) != JUMP_TRIM) |-> $past(
      jump_state_r
  ) == JUMP_BLANK);
  a_no_step_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_step_valid |-> !i_ctrl.hold);
  a_hold_freezes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl.hold && $past(
      i_ctrl.hold
  ) && !preload_valid) |=> $stable(
      integ_r
  ));

endmodule
