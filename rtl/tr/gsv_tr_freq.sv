// =============================================================================
// gsv_tr_freq.sv : clock-frequency measurement and phase-jump value
// =============================================================================

module gsv_tr_freq
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int DET_W = 16,
    parameter int AGE_HALF = 200,
    parameter int AGE_CYCLES = 70,
    parameter int DRAIN = 35
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // loop fields are read by the loop
    input  tr_ctrl_t                     i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_beat,
    input  logic                         i_det_valid,
    input  logic signed [     DET_W-1:0] i_det_re,
    input  logic signed [     DET_W-1:0] i_det_im,
    input  logic signed [     DET_W-1:0] i_trace_re,
    input  logic signed [     DET_W-1:0] i_trace_im,
    input  logic signed [   DELTA_W+3:0] i_delta,
    input  logic                         i_slew_valid,
    output logic                         o_start,
    output logic                         o_measuring,
    output logic                         o_last_block,
    output logic                         o_freq_load,
    output logic signed [   DELTA_W+3:0] o_preload,
    output logic signed [FREQ_ANGLE_W:0] o_jump_phase
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FRAC_W = DELTA_W;
  localparam int WIDE_W = DELTA_W + 4;
  localparam int LOG_2P = $clog2(2 * P);
  localparam int BLOCK_BEATS = NNEW / (2 * P);
  localparam int LOG_BLOCK = $clog2(BLOCK_BEATS);
  localparam int SUM_W = DET_W + LOG_BLOCK + 1;
  localparam int PROD_W = 2 * DET_W + 2;
  localparam int RSUM_W = PROD_W + 9;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  localparam wide_t DELTA_LIM = wide_t'(1) <<< (FRAC_W - 3 - LOG_2P);

  function automatic wide_t clamp(wide_t value, wide_t limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Measurement state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MEAS_IDLE  = 2'd0,
    MEAS_RUN   = 2'd1,
    MEAS_ANGLE = 2'd2
  } meas_state_e;

  meas_state_e meas_state_r;
  wide_t       delta_r;
  logic        start;

  assign start       = i_ctrl.freq_est && !i_ctrl.hold;
  assign o_start     = start;
  assign o_measuring = meas_state_r != MEAS_IDLE;
  assign delta_r     = i_delta;

  // ---------------------------------------------------------------------------
  // Detector outputs that a jump step has not reached
  // ---------------------------------------------------------------------------
  // A pulse can abort a jump whose steps are still on their way to the
  // detector. The measurement skips the next DRAIN detector outputs after
  // every step, so that no block it sums straddles a step.
  localparam int DRAIN_W = $clog2(DRAIN + 1);

  logic [DRAIN_W-1:0] drain_r;
  logic               take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drain_r <= '0;
    else if (i_slew_valid) drain_r <= DRAIN_W'(DRAIN);
    else if (i_det_valid && drain_r != '0) drain_r <= drain_r - 1'b1;
  end

  assign take = i_det_valid && !i_ctrl.hold && drain_r == '0;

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
  logic                      freq_load;
  logic                      last_block_next;

  assign blocks = (i_ctrl.freq_blocks == '0) ? 8'd1 : i_ctrl.freq_blocks;
  assign block_end = take && (beat_r == (LOG_BLOCK + 1)'(BLOCK_BEATS - 1));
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
    end else if (start) begin
      meas_state_r <= MEAS_RUN;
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
        MEAS_RUN: begin
          if (take) begin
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
        MEAS_ANGLE: begin
          last_r <= 1'b0;
          if (freq_load) meas_state_r <= MEAS_IDLE;
        end
        default: ;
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
    if (!i_rst_n || start) begin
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
    end else if (start || meas_state_r != MEAS_RUN || block_end) begin
      trace_sum_re_r <= '0;
      trace_sum_im_r <= '0;
    end else if (take) begin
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
  localparam int FLIGHT_W = 3;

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
  logic                           angle_taken;
  logic        [    FLIGHT_W-1:0] flight_r;
  logic        [    FLIGHT_W-1:0] flight_next;
  logic        [    FLIGHT_W-1:0] stale_r;
  logic signed [FREQ_ANGLE_W-1:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */  // magnitude is not needed
  logic        [       DET_W-1:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rot_sh = ROT_SH_W'(norm_shift(
      norm_spread(NORM_IN_W'(rot_re_r)) | norm_spread(NORM_IN_W'(rot_im_r)), DET_W
  ));

  // feed_r: 0 normalize the rotation, 1 rotation, 2 block, then the trace
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) feed_r <= '0;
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

  // Angles of an aborted measurement still leave the CORDIC after the pulse
  // that restarts it, and are dropped.
  assign flight_next = flight_r + FLIGHT_W'(cordic_in_valid) - FLIGHT_W'(angle_valid);
  assign angle_taken = angle_valid && stale_r == '0 && !start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      stale_r  <= '0;
    end else begin
      flight_r <= flight_next;
      if (start) stale_r <= flight_next;
      else if (angle_valid && stale_r != '0) stale_r <= stale_r - 1'b1;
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
  logic        [       AGE_W-1:0] age_half_r;
  logic signed [  AGE_PROD_W-1:0] age_prod_r;
  phase_t                         half_diff_r;
  phase_t                         resolved_r;
  phase_t                         now_phase_r;
  wide_t                          preload_step;
  wide_t                          preload_raw_r;
  wide_t                          preload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) feed_last_r <= 1'b0;
    else feed_last_r <= feed_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start || meas_state_r != MEAS_ANGLE) begin
      angle_index_r <= '0;
    end else if (angle_taken) begin
      angle_index_r <= angle_index_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (angle_taken && angle_index_r == 3'd0) rot_angle_r <= angle;
    if (angle_taken && angle_index_r == 3'd1) block_phase_r <= phase_t'(angle);
    if (angle_taken && angle_index_r == 3'd2) trace_phase_r <= phase_t'(angle) <<< 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) jump_pipe_r <= '0;
    else jump_pipe_r <= {jump_pipe_r[2:0], angle_taken && angle_index_r == 3'd2};
  end

  always_ff @(posedge i_clk) begin
    age_prod_r  <= AGE_PROD_W'(rot_angle_r) * AGE_PROD_W'(age_half_r);
    half_diff_r <= trace_phase_r - block_phase_r;
    if (half_diff_r >= HALF_SAMPLE) resolved_r <= -ONE_SAMPLE - block_phase_r;
    else if (half_diff_r < -HALF_SAMPLE) resolved_r <= ONE_SAMPLE - block_phase_r;
    else resolved_r <= -block_phase_r;
    now_phase_r <= resolved_r - phase_t'(age_prod_r >>> (LOG_BLOCK + 1));
  end

  // Age in beats. AGE_HALF counts a beat on every cycle of the pipeline from
  // the last measured beat to the first beat the jump moves, so every idle
  // input cycle in that span takes a beat off. The span is read a few cycles
  // before the load, which misses gaps only at its end.
  localparam int IDLE_W = $clog2(AGE_CYCLES + 1);

  logic [AGE_CYCLES-1:0] idle_hist_r;
  logic [    IDLE_W-1:0] idle_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_hist_r  <= '0;
      idle_count_r <= '0;
    end else begin
      idle_hist_r  <= {idle_hist_r[AGE_CYCLES-2:0], !i_beat};
      idle_count_r <= idle_count_r + IDLE_W'(!i_beat) - IDLE_W'(idle_hist_r[AGE_CYCLES-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    age_half_r <= AGE_W'(AGE_HALF) - AGE_W'({idle_count_r, 1'b0});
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

  // A pulse in the cycle of the load aborts it too
  assign freq_load    = jump_pipe_r[3] && !start;
  assign o_freq_load  = freq_load;
  assign o_preload    = preload_r;
  assign o_jump_phase = now_phase_r;
  assign o_last_block = block_end && last_block_next && !start;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_angles_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    angle_taken |-> meas_state_r == MEAS_ANGLE && angle_index_r <= 3'd2);
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= 3'd3 && stale_r <= flight_r);
  a_idle_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_count_r == $countones(idle_hist_r));
  a_load_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_load |=> !o_freq_load);
  a_norm_width :
  assert property (@(posedge i_clk) RSUM_W <= NORM_IN_W);

endmodule
