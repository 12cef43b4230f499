// =============================================================================
// gsv_cpe_pol.sv : two-stage phase estimate of one polarization
// =============================================================================

module gsv_cpe_pol
  import gsv_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic [$clog2(P + 2)-1:0]       i_count,
    input  sym_t [              P:0]       i_sym,
    input  logic [        SYM_W+1:0]       i_thresh,
    input  logic                           i_qpsk,
    input  logic [              3:0]       i_weight_in,
    input  logic [              3:0]       i_weight_out,
    input  logic [              6:0]       i_length,
    input  logic [              6:0]       i_length2,
    output logic                           o_sum_valid,
    output logic [              P:0][23:0] o_sum_re,
    output logic [              P:0][23:0] o_sum_im,
    input  logic [              P:0][23:0] i_sum_re,
    input  logic [              P:0][23:0] i_sum_im,
    input  logic [             15:0]       i_offset,
    output logic [              P:0][12:0] o_mag,
    output logic [              P:0]       o_outer,
    output logic                           o_valid,
    output logic [$clog2(P + 2)-1:0]       o_count,
    output logic [              P:0][15:0] o_phase,
    output logic [              P:0][ 1:0] o_step
);

  // ---------------------------------------------------------------------------
  // Sizes and latencies
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ANGLE_W = 16;
  localparam int MAG_W = SYM_W + 1;
  localparam int CORDIC_LAT = ANGLE_W + 1;
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int SUM_LAT = 1 + PREFIX_LAT + 3;
  localparam int JOINT_LAT = 6;
  localparam int WINDOW_LAT = SUM_LAT + JOINT_LAT + CORDIC_LAT + 1;
  localparam int WINDOW2_LAT = SUM_LAT + CORDIC_LAT;
  localparam int UNWRAP_LAT = 1 + PREFIX_LAT + 2;
  localparam int ROT_LAT = 4;
  localparam int LAG = MAX_WIN / 2;
  localparam int TERM_W = 18;
  localparam int TERM2_W = SYM_W + 2;
  localparam int SUM_W = TERM_W + 6;
  localparam int SUM2_W = TERM2_W + 7;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int CLASS_LAT = CORDIC_LAT + 1;
  localparam int LATENCY = CORDIC_LAT + 3 + WINDOW_LAT + UNWRAP_LAT + ROT_LAT + 1 + WINDOW2_LAT + 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Angle and magnitude per symbol
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][ANGLE_W-1:0] angle;
  logic [  SLOTS-1:0][  MAG_W-1:0] mag;
  /* verilator lint_off UNUSEDSIGNAL */  // one valid is checked against the delay line
  logic [  SLOTS-1:0]              cordic_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            valid_cordic;
  logic [COUNT_W-1:0]              count_cordic;
  sym_t [  SLOTS-1:0]              sym_cordic;

  for (genvar i = 0; i < SLOTS; i++) begin : g_cordic
    gsv_cordic #(
        .IN_W   (SYM_W),
        .ANGLE_W(ANGLE_W),
        .MAG_W  (MAG_W)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_re   (i_sym[i].re),
        .i_im   (i_sym[i].im),
        .o_valid(cordic_valid[i]),
        .o_angle(angle[i]),
        .o_mag  (mag[i])
    );
  end

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (CORDIC_LAT),
      .RESET(1'b1)
  ) u_delay_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({i_valid, i_count}),
      .o_data ({valid_cordic, count_cordic})
  );

  gsv_carrier_delay #(
      .W(SLOTS * $bits(sym_t)),
      .N(CORDIC_LAT)
  ) u_delay_sym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_sym),
      .o_data (sym_cordic)
  );

  assign o_mag = mag;

  // ---------------------------------------------------------------------------
  // Ring class, weight and fourth-power angle
  // ---------------------------------------------------------------------------
  // Inner symbols get half a turn after x4, so the sum angle is 4 phi itself.
  logic [  SLOTS-1:0][ANGLE_W-1:0] power_angle_r;
  logic [  SLOTS-1:0][        3:0] weight_r;
  logic [  SLOTS-1:0]              outer_r;
  sym_t [  SLOTS-1:0]              sym_class_r;
  logic                            valid_class_r;
  logic [COUNT_W-1:0]              count_class_r;
  logic [        6:0]              length_class_r;
  logic [        6:0]              length2_class_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      logic outer;
      outer = i_qpsk || (MAG_W + 1)'(mag[i]) >= i_thresh;
      outer_r[i]       <= outer;
      weight_r[i]      <= outer ? i_weight_out : i_weight_in;
      power_angle_r[i] <= (angle[i] << 2) + (outer ? '0 : ANGLE_W'(1 << (ANGLE_W - 1)));
    end
    sym_class_r <= sym_cordic;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_class_r   <= 1'b0;
      count_class_r   <= '0;
      length_class_r  <= 7'(MIN_WIN);
      length2_class_r <= 7'(MIN_WIN);
    end else begin
      valid_class_r   <= valid_cordic;
      count_class_r   <= count_cordic;
      length_class_r  <= i_length;
      length2_class_r <= i_length2;
    end
  end

  assign o_outer = outer_r;

  // ---------------------------------------------------------------------------
  // Weighted unit phasors
  // ---------------------------------------------------------------------------
  logic signed [  SLOTS-1:0][      13:0] cos_r;
  logic signed [  SLOTS-1:0][      13:0] sin_r;
  logic        [  SLOTS-1:0][       3:0] weight_phasor_r;
  logic        [  SLOTS-1:0][TERM_W-1:0] term_re_r;
  logic        [  SLOTS-1:0][TERM_W-1:0] term_im_r;
  logic                                  valid_phasor_r;
  logic        [COUNT_W-1:0]             count_phasor_r;
  logic                                  valid_term_r;
  logic        [COUNT_W-1:0]             count_term_r;
  logic        [        6:0]             length_term;

  for (genvar i = 0; i < SLOTS; i++) begin : g_phasor
    logic signed [13:0] cos_value;
    logic signed [13:0] sin_value;

    gsv_carrier_sincos #(
        .PHASE_W(ANGLE_W)
    ) u_sincos (
        .i_phase(power_angle_r[i]),
        .o_cos  (cos_value),
        .o_sin  (sin_value)
    );

    always_ff @(posedge i_clk) begin
      cos_r[i]           <= cos_value;
      sin_r[i]           <= sin_value;
      weight_phasor_r[i] <= weight_r[i];
      term_re_r[i]       <= TERM_W'($signed({1'b0, weight_phasor_r[i]}) * $signed(cos_r[i]));
      term_im_r[i]       <= TERM_W'($signed({1'b0, weight_phasor_r[i]}) * $signed(sin_r[i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_phasor_r <= 1'b0;
      count_phasor_r <= '0;
      valid_term_r   <= 1'b0;
      count_term_r   <= '0;
    end else begin
      valid_phasor_r <= valid_class_r;
      count_phasor_r <= count_class_r;
      valid_term_r   <= valid_phasor_r;
      count_term_r   <= count_phasor_r;
    end
  end

  gsv_carrier_delay #(
      .W    (7),
      .N    (2),
      .RESET(1'b1)
  ) u_delay_length (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (length_class_r),
      .o_data (length_term)
  );

  // ---------------------------------------------------------------------------
  // Stage 1 window and unwrapping
  // ---------------------------------------------------------------------------
  logic                     valid_unwrap;
  logic [COUNT_W-1:0]       count_unwrap;
  logic [  SLOTS-1:0][15:0] phase_unwrap;
  logic [  SLOTS-1:0][ 1:0] step_unwrap;

  logic                     valid_sum;
  logic [COUNT_W-1:0]       count_sum;

  gsv_cpe_window #(
      .P    (P),
      .IN_W (TERM_W),
      .SUM_W(SUM_W)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_term_r),
      .i_count (count_term_r),
      .i_length(length_term),
      .i_re    (term_re_r),
      .i_im    (term_im_r),
      .o_valid (valid_sum),
      .o_count (count_sum),
      .o_re    (o_sum_re),
      .o_im    (o_sum_im)
  );

  assign o_sum_valid = valid_sum;

  // The sums leave for the joint option and return JOINT_LAT cycles later.
  logic               valid_joint;
  logic [COUNT_W-1:0] count_joint;

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (JOINT_LAT),
      .RESET(1'b1)
  ) u_delay_joint (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_sum, count_sum}),
      .o_data ({valid_joint, count_joint})
  );

  logic [  SLOTS-1:0][ANGLE_W-1:0] sum_angle;
  /* verilator lint_off UNUSEDSIGNAL */  // one valid is checked, magnitudes unused
  logic [  SLOTS-1:0]              sum_valid;
  logic [  SLOTS-1:0][        7:0] sum_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            valid_angle;
  logic [COUNT_W-1:0]              count_angle;
  logic [ANGLE_W-1:0]              offset_angle;

  for (genvar i = 0; i < SLOTS; i++) begin : g_angle
    gsv_cordic #(
        .IN_W   (SUM_W),
        .ANGLE_W(ANGLE_W),
        .MAG_W  (8)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_joint),
        .i_re   (i_sum_re[i]),
        .i_im   (i_sum_im[i]),
        .o_valid(sum_valid[i]),
        .o_angle(sum_angle[i]),
        .o_mag  (sum_mag[i])
    );
  end

  gsv_carrier_delay #(
      .W    (1 + COUNT_W + ANGLE_W),
      .N    (CORDIC_LAT),
      .RESET(1'b1)
  ) u_delay_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_joint, count_joint, i_offset}),
      .o_data ({valid_angle, count_angle, offset_angle})
  );

  logic [  SLOTS-1:0][ANGLE_W-1:0] power_sum_angle;
  logic                            valid_window;
  logic [COUNT_W-1:0]              count_window;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) power_sum_angle[i] <= sum_angle[i] - offset_angle;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_window <= 1'b0;
      count_window <= '0;
    end else begin
      valid_window <= valid_angle;
      count_window <= count_angle;
    end
  end

  gsv_cpe_unwrap #(
      .P(P)
  ) u_unwrap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_window),
      .i_count(count_window),
      .i_angle(power_sum_angle),
      .o_valid(valid_unwrap),
      .o_count(count_unwrap),
      .o_phase(phase_unwrap),
      .o_step (step_unwrap)
  );

  // ---------------------------------------------------------------------------
  // Symbols and classes LAG positions back, aligned with stage 1
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sym_t sym;
    logic outer;
  } lag_sym_t;

  lag_sym_t [    SLOTS-1:0] lag_sym;
  lag_sym_t [    SLOTS-1:0] lag_sym_r;
  lag_sym_t [    SLOTS-1:0] lag_sym_stage2;
  /* verilator lint_off UNUSEDSIGNAL */  // only the lagged slots are read
  lag_sym_t [LAG+SLOTS-1:0] lag_sym_window;
  /* verilator lint_on UNUSEDSIGNAL */
  lag_sym_t [    SLOTS-1:0] class_sym;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) class_sym[i] = '{sym: sym_class_r[i], outer: outer_r[i]};
  end

  gsv_slot_window #(
      .P(P),
      .H(LAG),
      .W($bits(lag_sym_t))
  ) u_lag_sym (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_class_r),
      .i_count (count_class_r),
      .i_data  (class_sym),
      .o_window(lag_sym_window)
  );

  assign lag_sym = lag_sym_window[SLOTS-1:0];

  always_ff @(posedge i_clk) lag_sym_r <= lag_sym;

  gsv_carrier_delay #(
      .W(SLOTS * $bits(lag_sym_t)),
      .N(2 + WINDOW_LAT + UNWRAP_LAT - 1)
  ) u_delay_lag_sym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (lag_sym_r),
      .o_data (lag_sym_stage2)
  );

  // ---------------------------------------------------------------------------
  // Stage 2 rotation by the stage 1 phase
  // ---------------------------------------------------------------------------
  logic signed [  SLOTS-1:0][SYM_W-1:0] rot_re;
  logic signed [  SLOTS-1:0][SYM_W-1:0] rot_im;
  logic        [  SLOTS-1:0]            outer_rot;
  logic        [  SLOTS-1:0]            outer_stage2;
  logic                                 valid_rot;
  logic        [COUNT_W-1:0]            count_rot;

  for (genvar i = 0; i < SLOTS; i++) begin : g_rotate
    gsv_carrier_rotate #(
        .NUM    (1),
        .IN_W   (SYM_W),
        .OUT_W  (SYM_W),
        .PHASE_W(16)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_phase(phase_unwrap[i]),
        .i_re   (lag_sym_stage2[i].sym.re),
        .i_im   (lag_sym_stage2[i].sym.im),
        .o_re   (rot_re[i]),
        .o_im   (rot_im[i])
    );
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) outer_stage2[i] = lag_sym_stage2[i].outer;
  end

  gsv_carrier_delay #(
      .W(SLOTS),
      .N(ROT_LAT)
  ) u_delay_outer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (outer_stage2),
      .o_data (outer_rot)
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (ROT_LAT),
      .RESET(1'b1)
  ) u_delay_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_unwrap, count_unwrap}),
      .o_data ({valid_rot, count_rot})
  );

  // ---------------------------------------------------------------------------
  // Ring-aware decision, z d* up to the ring's scale
  // ---------------------------------------------------------------------------
  // Inner decisions lie at odd multiples of pi/4, so z d* is formed as
  // z (sign re - j sign im) and carries a factor sqrt(2) on that ring.
  logic [  SLOTS-1:0][TERM2_W-1:0] error_re_r;
  logic [  SLOTS-1:0][TERM2_W-1:0] error_im_r;
  logic                            valid_error_r;
  logic [COUNT_W-1:0]              count_error_r;
  logic [        6:0]              length2_term;
  logic [        6:0]              length2_error;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      logic signed [TERM2_W-1:0] re;
      logic signed [TERM2_W-1:0] im;
      logic signed [TERM2_W-1:0] abs_re;
      logic signed [TERM2_W-1:0] abs_im;
      re     = TERM2_W'($signed(rot_re[i]));
      im     = TERM2_W'($signed(rot_im[i]));
      abs_re = re[TERM2_W-1] ? -re : re;
      abs_im = im[TERM2_W-1] ? -im : im;
      if (outer_rot[i]) begin
        if (abs_re >= abs_im) begin
          error_re_r[i] <= re[TERM2_W-1] ? -re : re;
          error_im_r[i] <= re[TERM2_W-1] ? -im : im;
        end else begin
          error_re_r[i] <= im[TERM2_W-1] ? -im : im;
          error_im_r[i] <= im[TERM2_W-1] ? re : -re;
        end
      end else begin
        error_re_r[i] <= (re[TERM2_W-1] ? -re : re) + (im[TERM2_W-1] ? -im : im);
        error_im_r[i] <= (re[TERM2_W-1] ? -im : im) - (im[TERM2_W-1] ? -re : re);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_error_r <= 1'b0;
      count_error_r <= '0;
    end else begin
      valid_error_r <= valid_rot;
      count_error_r <= count_rot;
    end
  end

  gsv_carrier_delay #(
      .W    (7),
      .N    (WINDOW_LAT + UNWRAP_LAT + ROT_LAT + 1),
      .RESET(1'b1)
  ) u_delay_length2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (length2_term),
      .o_data (length2_error)
  );

  gsv_carrier_delay #(
      .W    (7),
      .N    (2),
      .RESET(1'b1)
  ) u_delay_length2_term (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (length2_class_r),
      .o_data (length2_term)
  );

  // ---------------------------------------------------------------------------
  // Stage 2 window
  // ---------------------------------------------------------------------------
  logic                            valid_refine;
  logic [COUNT_W-1:0]              count_refine;
  logic [  SLOTS-1:0][ANGLE_W-1:0] refine_angle;

  logic                            valid_sum2;
  logic [COUNT_W-1:0]              count_sum2;
  logic [  SLOTS-1:0][ SUM2_W-1:0] sum2_re;
  logic [  SLOTS-1:0][ SUM2_W-1:0] sum2_im;
  /* verilator lint_off UNUSEDSIGNAL */  // one valid is checked, magnitudes unused
  logic [  SLOTS-1:0]              refine_valid;
  logic [  SLOTS-1:0][        7:0] refine_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  gsv_cpe_window #(
      .P    (P),
      .IN_W (TERM2_W),
      .SUM_W(SUM2_W)
  ) u_window2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_error_r),
      .i_count (count_error_r),
      .i_length(length2_error),
      .i_re    (error_re_r),
      .i_im    (error_im_r),
      .o_valid (valid_sum2),
      .o_count (count_sum2),
      .o_re    (sum2_re),
      .o_im    (sum2_im)
  );

  for (genvar i = 0; i < SLOTS; i++) begin : g_refine
    gsv_cordic #(
        .IN_W   (SUM2_W),
        .ANGLE_W(ANGLE_W),
        .MAG_W  (8)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_sum2),
        .i_re   (sum2_re[i]),
        .i_im   (sum2_im[i]),
        .o_valid(refine_valid[i]),
        .o_angle(refine_angle[i]),
        .o_mag  (refine_mag[i])
    );
  end

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (CORDIC_LAT),
      .RESET(1'b1)
  ) u_delay_refine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_sum2, count_sum2}),
      .o_data ({valid_refine, count_refine})
  );

  // ---------------------------------------------------------------------------
  // Stage 1 phase and steps LAG positions back, aligned with stage 2
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0] phase;
    logic [1:0]  step;
  } lag_phase_t;

  lag_phase_t [    SLOTS-1:0] unwrap_phase;
  /* verilator lint_off UNUSEDSIGNAL */  // only the lagged slots are read
  lag_phase_t [LAG+SLOTS-1:0] lag_phase_window;
  /* verilator lint_on UNUSEDSIGNAL */
  lag_phase_t [    SLOTS-1:0] lag_phase_r;
  lag_phase_t [    SLOTS-1:0] lag_phase_stage2;

  always_comb begin
    for (int i = 0; i < SLOTS; i++)
    unwrap_phase[i] = '{phase: phase_unwrap[i], step: step_unwrap[i]};
  end

  gsv_slot_window #(
      .P(P),
      .H(LAG),
      .W($bits(lag_phase_t))
  ) u_lag_phase (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_unwrap),
      .i_count (count_unwrap),
      .i_data  (unwrap_phase),
      .o_window(lag_phase_window)
  );

  always_ff @(posedge i_clk) lag_phase_r <= lag_phase_window[SLOTS-1:0];

  gsv_carrier_delay #(
      .W(SLOTS * $bits(lag_phase_t)),
      .N(ROT_LAT + 1 + WINDOW2_LAT - 1)
  ) u_delay_lag_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (lag_phase_r),
      .o_data (lag_phase_stage2)
  );

  // ---------------------------------------------------------------------------
  // Total phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      o_phase[i] <= lag_phase_stage2[i].phase + refine_angle[i];
      o_step[i]  <= lag_phase_stage2[i].step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_count <= '0;
    end else begin
      o_valid <= valid_refine;
      o_count <= count_refine;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_cordic_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_valid[0] == valid_cordic);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));
  a_joint_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid[0] == valid_angle);
  a_refine_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refine_valid[0] == valid_refine);
  a_stage_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_refine |-> count_refine >= COUNT_W'(P - 1));

endmodule
