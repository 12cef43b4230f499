// =============================================================================
// gsv_ctrl_seq.sv : acquisition sequencer
// =============================================================================

module gsv_ctrl_seq
  import gsv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_blk_start,

    // software controls
    input logic             i_en,
    input logic             i_hold,
    input logic             i_skip_scan,
    input logic             i_force,
    input logic [ 3:0]      i_force_state,
    input logic [ 6:0][7:0] i_timeout,       // SCAN, TIMING, CMA, FREQ, PHASE, FRAME, DD
    input logic [ 7:0]      i_cma_blocks,
    input logic [ 7:0]      i_phase_blocks,
    input logic [15:0]      i_rde_thresh,
    input logic [15:0]      i_dd_thresh,
    input logic [ 7:0]      i_rde_updates,
    input logic [ 7:0]      i_dd_updates,
    input logic [23:0]      i_freq_tol,
    input logic [ 7:0]      i_freq_blocks,

    // unit status
    input logic                    i_los,
    input logic                    i_scan_result,
    input logic                    i_seq_busy,
    input logic                    i_freq_done,
    input logic                    i_tr_locked,
    input logic                    i_elastic_err,
    input logic                    i_adapt_update,
    input logic        [     15:0] i_error_power,
    input logic                    i_uneven,
    input logic                    i_foe_update,
    input logic signed [NCO_W-1:0] i_foe_residual,
    input logic                    i_radii_valid,
    input logic                    i_collapse,
    input logic                    i_fs_locked,

    // unit drive
    output logic        o_seq_commit,
    output logic        o_scan_en,
    output logic        o_loop_en,
    output logic        o_freq_est,
    output adapt_mode_e o_adapt_mode,
    output logic        o_foe_en,
    output logic        o_foe_first,
    output logic        o_cpe_en,
    output logic        o_tracker_en,
    output logic        o_fs_en,
    output logic        o_out_en,
    output logic        o_los_hold,

    // status and events
    output seq_state_e        o_state,
    output logic              o_stage_met,
    output logic       [ 7:0] o_retries,
    output logic       [15:0] o_stage_blocks,
    output logic              o_locked_event,
    output logic              o_retry_event,
    output logic              o_met_event
);

  localparam int STAGE_SCAN = 0;
  localparam int STAGE_TIMING = 1;
  localparam int STAGE_CMA = 2;
  localparam int STAGE_FREQ = 3;
  localparam int STAGE_PHASE = 4;
  localparam int STAGE_FRAME = 5;
  localparam int STAGE_DD = 6;

  seq_state_e        state_r;
  seq_state_e        state_nxt;
  logic              step_r;  // second step inside SCAN, TIMING and CMA
  logic              step_nxt;
  logic              enter;
  logic              met_r;
  logic              met_nxt;
  logic              criterion;
  logic       [15:0] blocks_r;
  logic       [ 7:0] retries_r;
  logic              retry;
  seq_state_e        restart_state;
  logic       [ 7:0] timeout;
  logic              timed_out;
  logic              failed;
  logic              busy_seen_r;
  logic       [ 7:0] good_blocks_r;

  // ---------------------------------------------------------------------------
  // Error power runs in RDE and DD
  // ---------------------------------------------------------------------------
  // A run counts successive adaptation updates at or under the threshold of
  // the mode, in DD with the outputs within 3 dB of each other. The first
  // update after the mode changes is skipped, because the mode reaches the
  // adaptation a few cycles after the sequencer sets it.
  logic              mode_start;
  logic              update_r;
  logic              power_low;
  logic              power_low_r;
  logic              skip_r;
  logic       [ 7:0] power_run_r;
  logic       [ 7:0] rde_need;
  logic       [ 7:0] dd_need;

  // The adaptation reports full scale while its outputs are coupled, and CMA
  // then runs on past CMA_BLOCKS, because RDE does not separate a mixed pair.
  logic              outputs_coupled;

  assign outputs_coupled = (i_error_power == 16'hffff);

  assign power_low = (state_r == SEQ_DD) ? (i_error_power <= i_dd_thresh) && !i_uneven :
      (i_error_power <= i_rde_thresh);

  assign rde_need = (i_rde_updates == '0) ? 8'd1 : i_rde_updates;
  assign dd_need  = (i_dd_updates == '0) ? 8'd1 : i_dd_updates;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r    <= 1'b0;
      power_low_r <= 1'b0;
    end else begin
      update_r    <= i_adapt_update;
      power_low_r <= power_low;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || enter || mode_start) begin
      skip_r      <= 1'b1;
      power_run_r <= '0;
    end else if (update_r) begin
      skip_r <= 1'b0;
      if (skip_r || !power_low_r) begin
        power_run_r <= '0;
      end else if (power_run_r != '1) begin
        power_run_r <= power_run_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency residual windows
  // ---------------------------------------------------------------------------
  // The magnitudes of the residuals in each window of FREQ_BLOCKS blocks are
  // summed, and the window passes when their mean is within the tolerance,
  // sum |r| <= n x FREQ_TOL for n >= 1 estimates. Residuals of both signs
  // therefore never cancel. Sums are kept in units of 2^8 NCO steps so that
  // 255 of them fit in 32 bits.
  localparam int SUM_SHIFT = 8;

  logic                    foe_valid_r;
  logic signed [NCO_W-1:0] residual_r;
  logic                    magnitude_valid_r;
  logic        [NCO_W-1:0] magnitude_r;
  logic        [NCO_W-1:0] magnitude_step;
  logic        [      7:0] window_blocks_r;
  logic        [      7:0] window_need;
  logic                    window_end;
  logic        [     31:0] sum_r;
  logic        [      7:0] estimates_r;
  logic                    judge_r;
  logic        [     31:0] sum_judge_r;
  logic        [      7:0] judge_estimates_r;
  logic                    compare_r;
  logic        [     31:0] compare_sum_r;
  logic        [     31:0] allowed_r;
  logic                    freq_met_r;

  logic        [     31:0] allowed;

  assign window_need    = (i_freq_blocks == '0) ? 8'd1 : i_freq_blocks;
  assign allowed        = 32'(judge_estimates_r) * 32'(i_freq_tol);
  assign window_end     = i_blk_start && (window_blocks_r + 8'd1 >= window_need);
  assign magnitude_step = magnitude_r >> SUM_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      foe_valid_r       <= 1'b0;
      residual_r        <= '0;
      magnitude_valid_r <= 1'b0;
      magnitude_r       <= '0;
    end else begin
      foe_valid_r       <= i_foe_update;
      residual_r        <= i_foe_residual;
      magnitude_valid_r <= foe_valid_r;
      magnitude_r       <= residual_r[NCO_W-1] ? NCO_W'(-residual_r) : NCO_W'(residual_r);
    end
  end

  // Window sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || enter) begin
      window_blocks_r <= '0;
      sum_r           <= '0;
      estimates_r     <= '0;
    end else if (window_end) begin
      window_blocks_r <= '0;
      sum_r           <= magnitude_valid_r ? 32'(magnitude_step) : '0;
      estimates_r     <= 8'(magnitude_valid_r);
    end else begin
      if (i_blk_start) window_blocks_r <= window_blocks_r + 8'd1;
      if (magnitude_valid_r && (estimates_r != '1)) begin
        sum_r       <= sum_r + 32'(magnitude_step);
        estimates_r <= estimates_r + 8'd1;
      end
    end
  end

  // Judgement, product then compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || enter) begin
      judge_r           <= 1'b0;
      sum_judge_r       <= '0;
      judge_estimates_r <= '0;
      compare_r         <= 1'b0;
      compare_sum_r     <= '0;
      allowed_r         <= '0;
      freq_met_r        <= 1'b0;
    end else begin
      judge_r           <= window_end;
      sum_judge_r       <= sum_r;
      judge_estimates_r <= estimates_r;
      compare_r         <= judge_r && (judge_estimates_r != '0);
      compare_sum_r     <= sum_judge_r;
      allowed_r         <= allowed >> SUM_SHIFT;
      if (compare_r && (compare_sum_r <= allowed_r)) freq_met_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage criteria
  // ---------------------------------------------------------------------------
  always_comb begin
    criterion = 1'b0;
    case (state_r)
      SEQ_SCAN:   criterion = step_r && busy_seen_r && !i_seq_busy;
      SEQ_TIMING: criterion = step_r && i_tr_locked;
      SEQ_CMA:    criterion = step_r && (power_run_r >= rde_need);
      SEQ_FREQ:   criterion = freq_met_r;
      SEQ_PHASE:  criterion = good_blocks_r >= i_phase_blocks;
      SEQ_FRAME:  criterion = i_fs_locked;
      SEQ_DD:     criterion = power_run_r >= dd_need;
      default:    criterion = 1'b0;
    endcase
  end

  always_comb begin
    timeout = '0;
    case (state_r)
      SEQ_SCAN:   timeout = i_timeout[STAGE_SCAN];
      SEQ_TIMING: timeout = i_timeout[STAGE_TIMING];
      SEQ_CMA:    timeout = i_timeout[STAGE_CMA];
      SEQ_FREQ:   timeout = i_timeout[STAGE_FREQ];
      SEQ_PHASE:  timeout = i_timeout[STAGE_PHASE];
      SEQ_FRAME:  timeout = i_timeout[STAGE_FRAME];
      SEQ_DD:     timeout = i_timeout[STAGE_DD];
      default:    timeout = '0;
    endcase
  end

  // A FREQ window that closes on the timeout block is judged before the
  // restart, because its verdict reaches met_r four cycles after the block
  // start. Only that verdict is waited for, so under HOLD the timeout still
  // wins over an older pass.
  logic judging;
  logic verdict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || enter) verdict_r <= 1'b0;
    else verdict_r <= freq_met_r && !met_r;
  end

  assign judging = (state_r == SEQ_FREQ) &&
      (window_end || judge_r || compare_r || (freq_met_r && !met_r) || verdict_r);
  assign timed_out = (timeout != '0) && (blocks_r >= {8'd0, timeout}) && !judging;
  assign failed = i_elastic_err &&
      (state_r inside {SEQ_TIMING, SEQ_CMA, SEQ_FREQ, SEQ_PHASE, SEQ_FRAME, SEQ_DD, SEQ_LOCKED});
  assign restart_state = i_skip_scan ? SEQ_TIMING : SEQ_SCAN;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    met_nxt   = met_r || criterion;
    enter     = 1'b0;
    retry     = 1'b0;

    if (!i_en) begin
      state_nxt = SEQ_IDLE;
      enter     = (state_r != SEQ_IDLE);
    end else if (i_force && (i_force_state <= 4'(SEQ_LOS))) begin
      state_nxt = seq_state_e'(i_force_state);
      enter     = 1'b1;
    end else if (i_los && (state_r != SEQ_IDLE) && (state_r != SEQ_LOS)) begin
      state_nxt = SEQ_LOS;
      enter     = 1'b1;
    end else if (state_r == SEQ_LOS) begin
      if (!i_los) begin
        state_nxt = restart_state;
        enter     = 1'b1;
      end
    end else if (state_r == SEQ_IDLE) begin
      state_nxt = restart_state;
      enter     = 1'b1;
    end else if (!i_hold) begin
      if (failed || timed_out) begin
        state_nxt = restart_state;
        enter     = 1'b1;
        retry     = 1'b1;
      end else if ((state_r == SEQ_LOCKED) && !i_fs_locked) begin
        state_nxt = SEQ_FRAME;
        enter     = 1'b1;
      end else if (met_r) begin
        enter = 1'b1;
        case (state_r)
          SEQ_SCAN:   state_nxt = SEQ_TIMING;
          SEQ_TIMING: state_nxt = SEQ_CMA;
          SEQ_CMA:    state_nxt = SEQ_FREQ;
          SEQ_FREQ:   state_nxt = SEQ_PHASE;
          SEQ_PHASE:  state_nxt = SEQ_FRAME;
          SEQ_FRAME:  state_nxt = SEQ_DD;
          default:    state_nxt = SEQ_LOCKED;
        endcase
      end
    end

    // steps inside a stage go on under hold
    case (state_r)
      SEQ_SCAN:   step_nxt = step_r || i_scan_result;
      SEQ_TIMING: step_nxt = step_r || i_freq_done;
      SEQ_CMA:    step_nxt = step_r || ((blocks_r >= {8'd0, i_cma_blocks}) && !outputs_coupled);
      default:    step_nxt = step_r;
    endcase

    if (enter) begin
      step_nxt = 1'b0;
      met_nxt  = 1'b0;
    end
  end

  assign mode_start = (state_r == SEQ_CMA) && !step_r && step_nxt;

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEQ_IDLE;
      step_r        <= 1'b0;
      met_r         <= 1'b0;
      blocks_r      <= '0;
      retries_r     <= '0;
      busy_seen_r   <= 1'b0;
      good_blocks_r <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
      met_r   <= met_nxt;

      if (enter || (state_r == SEQ_IDLE)) begin
        blocks_r <= '0;
      end else if (i_blk_start && (blocks_r != '1)) begin
        blocks_r <= blocks_r + 1'b1;
      end

      if (retry && (retries_r != '1)) begin
        retries_r <= retries_r + 1'b1;
      end

      if (enter || !step_r) begin
        busy_seen_r <= 1'b0;
      end else if (i_seq_busy) begin
        busy_seen_r <= 1'b1;
      end

      if (enter || !i_radii_valid || i_collapse) begin
        good_blocks_r <= '0;
      end else if (i_blk_start && (good_blocks_r != '1)) begin
        good_blocks_r <= good_blocks_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit drive
  // ---------------------------------------------------------------------------
  logic        scan_en_r;
  logic        loop_en_r;
  logic        freq_est_r;
  adapt_mode_e adapt_mode_r;
  logic        foe_en_r;
  logic        foe_first_r;
  logic        cpe_en_r;
  logic        tracker_en_r;
  logic        fs_en_r;
  logic        out_en_r;
  logic        los_hold_r;
  logic        seq_commit_r;
  logic        locked_event_r;
  logic        retry_event_r;
  logic        met_event_r;
  logic        rde;

  logic        foe_en_nxt;

  assign rde = (state_nxt == SEQ_CMA) && step_nxt;
  assign foe_en_nxt = rde || (state_nxt inside {SEQ_FREQ, SEQ_PHASE, SEQ_FRAME, SEQ_DD, SEQ_LOCKED});

  // The estimator classifies rings with the tracked threshold, so a first
  // estimate taken before the radii are valid is repeated once they are. The
  // tracker runs from CMA entry, so this happens only with a CMA part
  // shorter than the tracker warm-up.
  logic radii_valid_r;
  logic radii_rise;
  logic foe_first_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) radii_valid_r <= 1'b0;
    else radii_valid_r <= i_radii_valid;
  end

  assign radii_rise = i_radii_valid && !radii_valid_r;
  assign foe_first_nxt = (foe_en_nxt && !foe_en_r && (state_nxt != SEQ_LOS)) ||
      (foe_en_r && foe_en_nxt && radii_rise);

  // LOS keeps the enables of the stage it interrupted and only holds the loops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_en_r      <= 1'b0;
      loop_en_r      <= 1'b0;
      freq_est_r     <= 1'b0;
      adapt_mode_r   <= ADAPT_OFF;
      foe_en_r       <= 1'b0;
      foe_first_r    <= 1'b0;
      cpe_en_r       <= 1'b0;
      tracker_en_r   <= 1'b0;
      fs_en_r        <= 1'b0;
      out_en_r       <= 1'b0;
      los_hold_r     <= 1'b0;
      seq_commit_r   <= 1'b0;
      locked_event_r <= 1'b0;
      retry_event_r  <= 1'b0;
      met_event_r    <= 1'b0;
    end else begin
      freq_est_r     <= enter && (state_nxt == SEQ_TIMING);
      foe_first_r    <= foe_first_nxt;
      seq_commit_r   <= (state_r == SEQ_SCAN) && !step_r && step_nxt && !enter;
      scan_en_r      <= (state_nxt == SEQ_SCAN) && !step_nxt;
      locked_event_r <= enter && (state_nxt == SEQ_LOCKED);
      retry_event_r  <= retry;
      met_event_r    <= criterion && !met_r && !enter;
      los_hold_r     <= (state_nxt == SEQ_LOS);
      out_en_r       <= (state_nxt == SEQ_LOCKED);

      if (state_nxt != SEQ_LOS) begin
        loop_en_r    <= !(state_nxt inside {SEQ_IDLE, SEQ_SCAN}) && !((state_nxt == SEQ_TIMING) && !step_nxt);
        foe_en_r <= foe_en_nxt;
        tracker_en_r <= state_nxt inside {SEQ_CMA, SEQ_FREQ, SEQ_PHASE, SEQ_FRAME, SEQ_DD, SEQ_LOCKED};
        cpe_en_r <= state_nxt inside {SEQ_PHASE, SEQ_FRAME, SEQ_DD, SEQ_LOCKED};
        fs_en_r <= state_nxt inside {SEQ_FRAME, SEQ_DD, SEQ_LOCKED};
        case (state_nxt)
          SEQ_CMA:                        adapt_mode_r <= step_nxt ? ADAPT_RDE : ADAPT_CMA;
          SEQ_FREQ, SEQ_PHASE, SEQ_FRAME: adapt_mode_r <= ADAPT_RDE;
          SEQ_DD, SEQ_LOCKED:             adapt_mode_r <= ADAPT_DD;
          default:                        adapt_mode_r <= ADAPT_OFF;
        endcase
      end
    end
  end

  assign o_seq_commit   = seq_commit_r;
  assign o_scan_en      = scan_en_r;
  assign o_loop_en      = loop_en_r;
  assign o_freq_est     = freq_est_r;
  assign o_adapt_mode   = adapt_mode_r;
  assign o_foe_en       = foe_en_r;
  assign o_foe_first    = foe_first_r;
  assign o_cpe_en       = cpe_en_r;
  assign o_tracker_en   = tracker_en_r;
  assign o_fs_en        = fs_en_r;
  assign o_out_en       = out_en_r;
  assign o_los_hold     = los_hold_r;
  assign o_state        = state_r;
  assign o_stage_met    = met_r;
  assign o_retries      = retries_r;
  assign o_stage_blocks = blocks_r;
  assign o_locked_event = locked_event_r;
  assign o_retry_event  = retry_event_r;
  assign o_met_event    = met_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_IDLE, SEQ_SCAN, SEQ_TIMING, SEQ_CMA, SEQ_FREQ, SEQ_PHASE, SEQ_FRAME,
                    SEQ_DD, SEQ_LOCKED, SEQ_LOS});

  a_idle_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> state_r == SEQ_IDLE);

  a_scan_only_in_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scan_en |-> state_r == SEQ_SCAN);

  a_output_only_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_en |-> state_r == SEQ_LOCKED);

  a_los_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_los_hold == (state_r == SEQ_LOS));

  a_window_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |=> window_blocks_r == '0);

  a_dd_uneven_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_DD && i_uneven |=> !power_low_r);

  a_skip_first_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r && skip_r |=> power_run_r == '0);

  a_pulses_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_commit |=> !o_seq_commit);
`endif

endmodule
