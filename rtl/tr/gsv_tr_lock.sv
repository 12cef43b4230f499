// =============================================================================
// gsv_tr_lock.sv : timing lock from error bias and spread
// =============================================================================

module gsv_tr_lock
  import gsv_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_track,
    input  logic signed [ANGLE_W-1:0] i_err,
    input  logic                      i_hold,
    input  logic                      i_loop_en,
    input  logic                      i_preload,
    output logic                      o_locked,
    output logic                      o_preloaded,
    output logic                      o_noisy
);

  localparam int LOG_BLOCK = $clog2(NNEW / (2 * P));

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
  localparam int NOISY_ON = 1 << (ANGLE_W - 4 + LOG_BLOCK);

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
  logic                         verdict_r;
  logic                         block_good_r;
  logic                         block_bad_r;
  lock_sum_t                    last_bias_r;
  lock_sum_t                    drift_r;
  logic                         steady;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_track_r <= 1'b0;
    end else begin
      lock_track_r <= i_track;
    end
  end

  always_ff @(posedge i_clk) begin
    err_abs <= i_err[ANGLE_W-1] ? ANGLE_W'(-i_err) : ANGLE_W'(i_err);
    err_r   <= i_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_hold) begin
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
    if (!i_rst_n || i_hold) begin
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

  // Detector noise for the loop gear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_noisy <= 1'b0;
    else if (judge_r) o_noisy <= spread_total_r > LOCK_SUM_W'(NOISY_ON);
  end

  // A preload counts until the loop is next opened
  logic loop_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_en_r  <= 1'b0;
      measured_r <= 1'b0;
    end else begin
      loop_en_r <= i_loop_en;
      if (i_preload) measured_r <= 1'b1;
      else if (loop_en_r && !i_loop_en) measured_r <= 1'b0;
    end
  end

  assign need = measured_r ? RUN_W'(LOCK_BLOCKS) : RUN_W'(OPEN_BLOCKS);
  assign o_preloaded = measured_r;

  // The first good block of a run has no drift to meet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_hold) begin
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
  a_unlocked_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> !o_locked);
  a_unlocked_without_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_loop_en |=> !o_locked);
  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_r <= RUN_W'(OPEN_BLOCKS));

endmodule
