// =============================================================================
// gsv_foe.sv : frequency-offset estimator, NCO and rotator
// =============================================================================

module gsv_foe
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 128
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  sb_t                                          i_sb,
    input  logic        [$clog2(P + 2)-1:0]              i_count,
    input  sym_t        [              P:0]              i_x,
    input  sym_t        [              P:0]              i_y,
    input  logic        [        SEQ_W-1:0]              i_seq,
    input  logic        [              P:0]              i_err,
    input  logic        [     RADIUS_W-1:0]              i_thresh,
    input  param_bank_t                                  i_bank,
    input  foe_ctrl_t                                    i_ctrl,
    output foe_status_t                                  o_status,
    output logic signed [        NCO_W-1:0]              o_residual,
    output sb_t                                          o_sb,
    output logic        [$clog2(P + 2)-1:0]              o_count,
    output sym_t        [              P:0]              o_x,
    output sym_t        [              P:0]              o_y,
    output logic        [        SEQ_W-1:0]              o_seq,
    output logic        [              P:0]              o_err,
    output logic        [              P:0][PHASE_W-1:0] o_phase
);

  // ---------------------------------------------------------------------------
  // Sizes and latencies
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int NCO_LAT = $clog2($clog2(SLOTS) + 1);
  localparam int ROT_LAT = ROTATE_LAT;
  localparam int ANGLE_W = 16;
  localparam int CORDIC_LAT = ANGLE_W + 1;
  localparam int TREE_LAT = $clog2(2 * SLOTS);
  localparam int SUM_W = 14 + TREE_LAT;
  localparam int ACC_W = SUM_W + 8;
  localparam int ANGLE_IN_W = ACC_W - 4;
  // Cycles from a change of lag or threshold to the first beat sum that
  // holds none of the old terms, with one beat of history for the lag.
  localparam int FLUSH = 6 + SINCOS_LAT + TREE_LAT;
  localparam int FLUSH_W = $clog2(FLUSH + 1);
  localparam int MIN_BEATS = 4;
  localparam int SYMBOLS_W = 13;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1 + NCO_LAT + ROT_LAT;
  /* verilator lint_on UNUSEDPARAM */

  localparam int BEAT_W = $bits(sb_t) + COUNT_W + SEQ_W + SLOTS;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  sb_t                sb_r;
  logic [COUNT_W-1:0] count_r;
  sym_t [  SLOTS-1:0] x_r;
  sym_t [  SLOTS-1:0] y_r;
  logic [  SEQ_W-1:0] seq_r;
  logic [  SLOTS-1:0] err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_r    <= '0;
      count_r <= '0;
    end else begin
      sb_r    <= i_sb;
      count_r <= i_count;
    end
  end

  always_ff @(posedge i_clk) begin
    x_r   <= i_x;
    y_r   <= i_y;
    seq_r <= i_seq;
    err_r <= i_err;
  end

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  logic [NCO_W-1:0]              freq_r;
  logic                          update_r;
  logic [SLOTS-1:0][PHASE_W-1:0] phase;

  gsv_foe_nco #(
      .P      (P),
      .PHASE_W(PHASE_W)
  ) u_nco (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sb_r.valid),
      .i_count(count_r),
      .i_freq (freq_r),
      .o_phase(phase)
  );

  // ---------------------------------------------------------------------------
  // Rotator
  // ---------------------------------------------------------------------------
  sym_t [SLOTS-1:0] x_nco;
  sym_t [SLOTS-1:0] y_nco;

  gsv_carrier_delay #(
      .W(2 * SLOTS * $bits(sym_t)),
      .N(NCO_LAT)
  ) u_delay_sym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({x_r, y_r}),
      .o_data ({x_nco, y_nco})
  );

  for (genvar i = 0; i < SLOTS; i++) begin : g_rotate
    logic signed [1:0][SYM_W-1:0] rot_re;
    logic signed [1:0][SYM_W-1:0] rot_im;

    gsv_carrier_rotate #(
        .NUM    (2),
        .IN_W   (SYM_W),
        .OUT_W  (SYM_W),
        .PHASE_W(PHASE_W)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_phase(phase[i]),
        .i_re   ({y_nco[i].re, x_nco[i].re}),
        .i_im   ({y_nco[i].im, x_nco[i].im}),
        .o_re   (rot_re),
        .o_im   (rot_im)
    );

    assign o_x[i].re = rot_re[0];
    assign o_x[i].im = rot_im[0];
    assign o_y[i].re = rot_re[1];
    assign o_y[i].im = rot_im[1];
  end

  // ---------------------------------------------------------------------------
  // Beat fields and phase, aligned with the rotator
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] beat_out;

  gsv_carrier_delay #(
      .W    (BEAT_W),
      .N    (NCO_LAT + ROT_LAT),
      .RESET(1'b1)
  ) u_delay_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({sb_r, count_r, seq_r, err_r}),
      .o_data (beat_out)
  );

  assign {o_sb, o_count, o_seq, o_err} = beat_out;

  gsv_carrier_delay #(
      .W(SLOTS * PHASE_W),
      .N(ROT_LAT)
  ) u_delay_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (phase),
      .o_data (o_phase)
  );

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  // The estimator reads the rotator input, so each sum carries the whole
  // offset and no estimate depends on the word in force while it was summed.
  foe_lag_e               lag_r;
  logic                   est_valid;
  logic     [COUNT_W-1:0] est_count;
  logic     [  SUM_W-1:0] est_re;
  logic     [  SUM_W-1:0] est_im;

  gsv_foe_est #(
      .P(P)
  ) u_est (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (sb_r.valid),
      .i_count (count_r),
      .i_x     (x_r),
      .i_y     (y_r),
      .i_thresh(i_thresh),
      .i_qpsk  (i_bank[sb_r.set].qpsk),
      .i_lag   (lag_r),
      .o_valid (est_valid),
      .o_count (est_count),
      .o_re    (est_re),
      .o_im    (est_im)
  );

  // ---------------------------------------------------------------------------
  // Estimate groups
  // ---------------------------------------------------------------------------
  // Groups follow each other without a gap. Only a new lag, ctrl.first or
  // ctrl.en drops the group in progress and the estimates still in the
  // CORDIC, and waits FLUSH cycles for sums free of the old lag or class.
  typedef enum logic [1:0] {
    EST_IDLE,
    EST_ACC,
    EST_WAIT
  } est_state_e;

  est_state_e                  state_r;
  logic       [ SYMBOLS_W-1:0] symbols_r;
  logic       [           1:0] beats_r;
  logic       [   FLUSH_W-1:0] wait_r;
  logic                        first_r;
  logic                        launch_r;
  logic       [     ACC_W-1:0] acc_re_r;
  logic       [     ACC_W-1:0] acc_im_r;
  logic       [ANGLE_IN_W-1:0] group_re_r;
  logic       [ANGLE_IN_W-1:0] group_im_r;
  logic       [ SYMBOLS_W-1:0] symbols_sum;
  logic       [ SYMBOLS_W-1:0] target;
  logic       [     ACC_W-1:0] sum_re;
  logic       [     ACC_W-1:0] sum_im;
  logic                        last_beat;
  logic                        restart;
  logic                        relag;
  logic                        apply;

  assign restart     = !i_ctrl.en || i_ctrl.first;
  assign target      = SYMBOLS_W'({i_ctrl.length, 4'd0});
  assign symbols_sum = symbols_r + SYMBOLS_W'(est_count);
  assign sum_re      = acc_re_r + ACC_W'($signed(est_re));
  assign sum_im      = acc_im_r + ACC_W'($signed(est_im));
  assign last_beat   = est_valid && symbols_sum >= target && beats_r == 2'(MIN_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (i_ctrl.first) begin
      first_r <= 1'b1;
    end else if (update_r) begin
      first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= EST_IDLE;
      symbols_r  <= '0;
      beats_r    <= '0;
      wait_r     <= '0;
      launch_r   <= 1'b0;
      acc_re_r   <= '0;
      acc_im_r   <= '0;
      group_re_r <= '0;
      group_im_r <= '0;
    end else begin
      launch_r <= 1'b0;

      if (!i_ctrl.en) begin
        state_r <= EST_IDLE;
      end else if (state_r == EST_IDLE || i_ctrl.first || relag) begin
        state_r <= EST_WAIT;
        wait_r  <= FLUSH_W'(FLUSH);
      end else if (state_r == EST_WAIT) begin
        if (wait_r == '0) state_r <= EST_ACC;
        else wait_r <= wait_r - FLUSH_W'(1);
      end else if (est_valid) begin
        if (last_beat) begin
          group_re_r <= sum_re[ACC_W-1:4];
          group_im_r <= sum_im[ACC_W-1:4];
          launch_r   <= 1'b1;
          symbols_r  <= '0;
          beats_r    <= '0;
          acc_re_r   <= '0;
          acc_im_r   <= '0;
        end else begin
          symbols_r <= symbols_sum;
          acc_re_r  <= sum_re;
          acc_im_r  <= sum_im;
          if (beats_r != 2'(MIN_BEATS - 1)) beats_r <= beats_r + 2'd1;
        end
      end

      if (state_r != EST_ACC) begin
        symbols_r <= '0;
        beats_r   <= '0;
        acc_re_r  <= '0;
        acc_im_r  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Angle of the sum
  // ---------------------------------------------------------------------------
  // The 4 lowest bits of the sum are dropped, so that the CORDIC adders stay
  // within 32 bits in both builds.
  logic                  angle_valid;
  logic [   ANGLE_W-1:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */  // the magnitude is not needed
  logic [           7:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CORDIC_LAT-1:0] live_r;
  logic                  accept;

  gsv_cordic #(
      .IN_W   (ANGLE_IN_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (8)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(launch_r),
      .i_re   (group_re_r),
      .i_im   (group_im_r),
      .o_valid(angle_valid),
      .o_angle(angle),
      .o_mag  (angle_mag)
  );

  // Estimates in the CORDIC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart || relag) live_r <= '0;
    else live_r <= {live_r[CORDIC_LAT-2:0], launch_r};
  end

  assign accept = angle_valid && live_r[CORDIC_LAT-1];

  // ---------------------------------------------------------------------------
  // Loop gain
  // ---------------------------------------------------------------------------
  // The first update after ctrl.first is taken at gain 1. Gear g then holds
  // for 2^g updates, so the word is close to the running mean of the
  // estimates until the gain reaches 2^-shift. A wider lag restarts the gear,
  // because its first estimate is already better than the mean of the
  // narrower ones before it.
  logic [ 3:0] gear_r;
  logic [15:0] gear_left_r;
  logic [ 3:0] gain_shift;
  logic        widened_r;

  assign gain_shift = first_r ? 4'd0 : ((gear_r < i_ctrl.shift) ? gear_r : i_ctrl.shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl.first || (update_r && widened_r)) begin
      gear_r      <= '0;
      gear_left_r <= '0;
    end else if (update_r && gear_r < i_ctrl.shift) begin
      if (gear_left_r == '0) begin
        gear_r      <= gear_r + 4'd1;
        gear_left_r <= (16'd2 << gear_r) - 16'd1;
      end else begin
        gear_left_r <= gear_left_r - 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency word
  // ---------------------------------------------------------------------------
  // The angle is 4 x lag times the whole offset, so it fixes the offset only
  // modulo 2^32 / (4 x lag). The residual is the difference from the word
  // taken within that range, plus or minus Rs / (8 x lag).
  localparam int RANGE_1_W = NCO_W - 2;
  localparam int RANGE_4_W = NCO_W - 4;
  localparam int RANGE_8_W = NCO_W - 5;

  logic        [RANGE_1_W-1:0] estimate;
  logic        [RANGE_1_W-1:0] diff_r;
  logic                        accept_r;
  logic signed [    NCO_W-1:0] residual;
  logic signed [    NCO_W-1:0] residual_r;
  logic signed [    NCO_W-1:0] delta_r;
  logic                        delta_valid_r;

  always_comb begin
    case (lag_r)
      FOE_LAG_4: estimate = RANGE_1_W'(angle) << (RANGE_4_W - ANGLE_W);
      FOE_LAG_8: estimate = RANGE_1_W'(angle) << (RANGE_8_W - ANGLE_W);
      default:   estimate = RANGE_1_W'(angle) << (RANGE_1_W - ANGLE_W);
    endcase
  end

  always_ff @(posedge i_clk) begin
    diff_r <= estimate - freq_r[RANGE_1_W-1:0];
  end

  always_comb begin
    case (lag_r)
      FOE_LAG_4: residual = NCO_W'($signed(diff_r[RANGE_4_W-1:0]));
      FOE_LAG_8: residual = NCO_W'($signed(diff_r[RANGE_8_W-1:0]));
      default:   residual = NCO_W'($signed(diff_r[RANGE_1_W-1:0]));
    endcase
  end

  // An estimate summed before ctrl.first or ctrl.en low never reaches the word.
  assign apply = delta_valid_r && !restart;

  // The word is kept within plus or minus Rs / 8 by dropping its two top bits.
  // Words a quarter turn per symbol apart turn each symbol by a multiple of
  // pi/2, which neither estimator sees, so noisy estimates before the
  // equalizer has converged could otherwise leave the word on an alias.
  logic [RANGE_1_W-1:0] freq_sum;

  assign freq_sum = RANGE_1_W'(freq_r + delta_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r      <= 1'b0;
      residual_r    <= '0;
      delta_r       <= '0;
      delta_valid_r <= 1'b0;
      update_r      <= 1'b0;
      freq_r        <= '0;
    end else begin
      accept_r      <= accept && !restart;
      delta_valid_r <= accept_r && !restart && !i_ctrl.hold;
      update_r      <= apply;
      if (accept_r) begin
        residual_r <= residual;
        delta_r    <= residual >>> gain_shift;
      end
      if (apply) freq_r <= NCO_W'($signed(freq_sum));
    end
  end

  // ---------------------------------------------------------------------------
  // Differential lag
  // ---------------------------------------------------------------------------
  // A lag of L reads plus or minus Rs / (8 L) and spreads about L times less
  // than adjacent symbols. The next estimate widens to lag 4 after a residual
  // within Rs / 128 and to lag 8 after one within Rs / 256 at lag 4 or 8,
  // each a quarter of the range it enters. A larger residual returns to lag
  // 1, so a wrapped reading never steers the word to an alias.
  localparam int NEAR8_LSB = 24;
  localparam int NEAR4_LSB = 25;

  logic residual_near4;
  logic residual_near8;

  assign residual_near4 = (residual_r[NCO_W-1:NEAR4_LSB] == '0) || (residual_r[NCO_W-1:NEAR4_LSB] == '1);
  assign residual_near8 = (residual_r[NCO_W-1:NEAR8_LSB] == '0) || (residual_r[NCO_W-1:NEAR8_LSB] == '1);

  foe_lag_e lag_nxt;

  always_comb begin
    if (residual_near8 && lag_r != FOE_LAG_1) lag_nxt = FOE_LAG_8;
    else if (residual_near4) lag_nxt = FOE_LAG_4;
    else lag_nxt = FOE_LAG_1;
  end

  assign relag = apply && (lag_nxt != lag_r);

  // Only a lag wider than any since ctrl.first restarts the gear, so a
  // tracking loop that drops to a narrower lag and back keeps its gain.
  foe_lag_e widest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      lag_r     <= FOE_LAG_1;
      widest_r  <= FOE_LAG_1;
      widened_r <= 1'b0;
    end else if (apply) begin
      lag_r     <= lag_nxt;
      widened_r <= lag_nxt > widest_r;
      if (lag_nxt > widest_r) widest_r <= lag_nxt;
    end
  end

  assign o_status.update = update_r;
  assign o_status.freq   = freq_r;
  assign o_residual      = residual_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb.valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));
  a_sb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));
  a_cordic_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_r |-> ##CORDIC_LAT angle_valid);
  a_launch_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_r |=> !launch_r [* MIN_BEATS - 1]);
  a_gain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_shift <= i_ctrl.shift);
  a_residual_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r |-> $stable(residual_r));
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      freq_r[NCO_W-1:RANGE_1_W-1] == '0 || freq_r[NCO_W-1:RANGE_1_W-1] == '1);
  a_accept_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_r |-> !delta_valid_r && !apply);

endmodule
