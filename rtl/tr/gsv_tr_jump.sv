// =============================================================================
// gsv_tr_jump.sv : phase jump, trim and step compensation after a preload
// =============================================================================

module gsv_tr_jump
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12,
    parameter int WIN = 4,
    parameter int AGE_HALF = 200,
    parameter int BLANK = 100
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_hold,
    input  logic                         i_err_valid,
    input  logic signed [   ANGLE_W-1:0] i_err,
    input  logic signed [   DELTA_W+3:0] i_delta,
    input  logic                         i_freq_load,
    input  logic signed [FREQ_ANGLE_W:0] i_jump_phase,
    input  logic                         i_abort,
    output logic                         o_settling,
    output logic                         o_slew_valid,
    output logic signed [   DELTA_W+3:0] o_slew_step,
    output logic                         o_trim_load,
    output logic signed [   DELTA_W+3:0] o_trim_value,
    output logic                         o_comp_valid,
    output logic signed [   ANGLE_W-1:0] o_comp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FRAC_W = DELTA_W;
  localparam int WIDE_W = DELTA_W + 4;
  localparam int LOG_2P = $clog2(2 * P);
  localparam int BLOCK_BEATS = NNEW / (2 * P);
  localparam int LOG_BLOCK = $clog2(BLOCK_BEATS);

  typedef logic signed [WIDE_W-1:0] wide_t;
  localparam wide_t DELTA_LIM = wide_t'(1) <<< (FRAC_W - 3 - LOG_2P);
  localparam wide_t CORR_LIM = wide_t'(1) <<< (FRAC_W - 2);

  function automatic wide_t clamp(wide_t value, wide_t limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  logic                         freq_load;
  logic signed [FREQ_ANGLE_W:0] now_phase_r;
  wide_t                        delta_r;
  logic                         settling;
  logic                         trim_load_r;
  wide_t                        trim_value_r;

  assign freq_load   = i_freq_load;
  assign now_phase_r = i_jump_phase;
  assign delta_r     = i_delta;

  // ---------------------------------------------------------------------------
  // Jump in steps of at most a quarter sample, then wait out the loop delay
  // ---------------------------------------------------------------------------
  // The first step is issued in the cycle that loads delta, so both reach the
  // same beat. Errors of beats that the jump has not reached are dropped. A
  // new FREQ_EST pulse aborts the jump, and the steps left are dropped.
  localparam int BLANK_W = $clog2(BLANK + 1);

  typedef enum logic [2:0] {
    JUMP_IDLE  = 3'd0,
    JUMP_SLEW  = 3'd1,
    JUMP_BLANK = 3'd2,
    JUMP_TRIM  = 3'd3,
    JUMP_STEP  = 3'd4,
    JUMP_SPLIT = 3'd5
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
  localparam int MEAN_W = ANGLE_W + 1;
  localparam int TRIM_PROD_W = MEAN_W + GAIN_W;
  localparam wide_t STEP_LIM = CORR_LIM <<< 2;

  typedef logic signed [TRIM_PROD_W-1:0] trim_prod_t;

  logic        [TRIM_CNT_W-1:0] trim_count_r;
  logic signed [TRIM_SUM_W-1:0] trim_sum_r;
  logic        [           1:0] step_phase_r;
  logic                         turn_r;
  logic                         turn;
  logic signed [   ANGLE_W-1:0] trim_err;
  logic signed [    MEAN_W-1:0] trim_mean_r;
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
  split_t trim_split;

  assign first_jump = wide_t'(now_phase_r) <<< (FRAC_W - FREQ_ANGLE_W);
  assign first_split = split(first_jump);
  assign rest_split = split(rest_r);
  assign trim_split = split(trim_step);
  assign settling = jump_state_r != JUMP_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_state_r <= JUMP_IDLE;
      rest_r       <= '0;
      slew_valid_r <= 1'b0;
      slew_step_r  <= '0;
      blank_r      <= '0;
    end else if (i_abort) begin
      jump_state_r <= JUMP_IDLE;
      rest_r       <= '0;
      slew_valid_r <= 1'b0;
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
          end else if (i_err_valid && !i_hold) begin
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
          if (i_err_valid && !i_hold && trim_count_r == TRIM_CNT_W'(BLOCK_BEATS - 1)) begin
            jump_state_r <= JUMP_STEP;
          end
        end
        JUMP_STEP: begin
          if (trim_step_valid) begin
            jump_state_r <= (trim_split.rest == '0) ? JUMP_IDLE : JUMP_SPLIT;
            rest_r       <= trim_split.rest;
            slew_valid_r <= 1'b1;
            slew_step_r  <= trim_split.step;
          end
        end
        default: begin
          if (rest_r == '0) begin
            jump_state_r <= JUMP_IDLE;
          end else if (i_err_valid && !i_hold) begin
            rest_r       <= rest_split.rest;
            slew_valid_r <= 1'b1;
            slew_step_r  <= rest_split.step;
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

  // A residual offset can carry the phase to the wrap of the detector at half
  // a sample, where errors of both signs would cancel in a plain mean. When
  // the first error of the block lies beyond a quarter sample, every error is
  // summed with half a turn added (its sign bit inverted), and the half turn
  // is taken off the mean again.
  assign turn = (trim_count_r == '0) ? (i_err[ANGLE_W-1] ^ i_err[ANGLE_W-2]) : turn_r;
  assign trim_err = {i_err[ANGLE_W-1] ^ turn, i_err[ANGLE_W-2:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || jump_state_r == JUMP_BLANK) begin
      trim_count_r <= '0;
      trim_sum_r   <= '0;
      turn_r       <= 1'b0;
    end else if (jump_state_r == JUMP_TRIM && i_err_valid && !i_hold) begin
      trim_count_r <= trim_count_r + 1'b1;
      trim_sum_r   <= trim_sum_r + TRIM_SUM_W'(trim_err);
      turn_r       <= turn;
    end
  end

  localparam logic signed [MEAN_W-1:0] HALF_TURN = MEAN_W'(1) <<< (ANGLE_W - 1);

  logic signed [MEAN_W-1:0] turned_mean;

  assign turned_mean = MEAN_W'(trim_sum_r >>> LOG_BLOCK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || jump_state_r != JUMP_STEP) step_phase_r <= '0;
    else if (step_phase_r != 2'd3) step_phase_r <= step_phase_r + 2'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!turn_r) trim_mean_r <= turned_mean;
    else if (turned_mean < 0) trim_mean_r <= turned_mean + HALF_TURN;
    else trim_mean_r <= turned_mean - HALF_TURN;
    freq_prod_r <= TRIM_PROD_W'(trim_mean_r) * TRIM_PROD_W'(GAIN_FREQ);
    step_prod_r <= TRIM_PROD_W'(trim_mean_r) * TRIM_PROD_W'(GAIN_STEP);
    trim_raw_r  <= delta_r - wide_t'(freq_prod_r >>> 15);
    step_raw_r  <= -(wide_t'(step_prod_r >>> 14) <<< (FRAC_W - ANGLE_W));
  end

  // The step may exceed the correction limit, so it is split like the jump
  assign trim_step = clamp(step_raw_r, STEP_LIM);
  assign trim_step_valid = jump_state_r == JUMP_STEP && step_phase_r == 2'd3 && !i_hold && !i_abort;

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
    if (!i_rst_n || i_abort) begin
      comp_count_r <= '0;
      comp_r       <= '0;
    end else if (trim_step_valid) begin
      comp_count_r <= BLANK_W'(BLANK);
      comp_r       <= ANGLE_W'(trim_step >>> (FRAC_W - ANGLE_W));
    end else if (i_err_valid && comp_count_r != '0) begin
      comp_count_r <= comp_count_r - 1'b1;
    end
  end

  assign o_settling   = settling;
  assign o_slew_valid = slew_valid_r;
  assign o_slew_step  = slew_step_r;
  assign o_trim_load  = trim_load_r;
  assign o_trim_value = trim_value_r;
  assign o_comp_valid = comp_count_r != '0;
  assign o_comp       = comp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_jump_within_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    freq_load |-> (first_jump <= (CORR_LIM <<< 2) && first_jump >= -(CORR_LIM <<< 2)));
  a_trim_after_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (jump_state_r == JUMP_TRIM && $past(
      jump_state_r
  ) != JUMP_TRIM) |-> $past(
      jump_state_r
  ) == JUMP_BLANK);
  a_no_step_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_step_valid |-> !i_hold);
  a_split_within_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_state_r == JUMP_SPLIT |-> (rest_r <= STEP_LIM && rest_r >= -STEP_LIM && $past(
      jump_state_r
  ) inside {JUMP_STEP, JUMP_SPLIT}));
  a_abort_idles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> jump_state_r == JUMP_IDLE && !slew_valid_r && !trim_load_r);
  a_no_load_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(freq_load && i_abort));
  a_step_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slew_valid_r |-> (slew_step_r <= CORR_LIM && slew_step_r >= -CORR_LIM));

endmodule
