// =============================================================================
// gsv_cpe_pol.sv : two-stage phase estimate of one polarization
// =============================================================================

module gsv_cpe_pol
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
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
  localparam int WINDOW_LAT = SUM_LAT + JOINT_LAT + CORDIC_LAT + 1;
  localparam int UNWRAP_LAT = 1 + PREFIX_LAT + 2;
  localparam int TERM_LAT = SINCOS_LAT + 2;
  localparam int ALIGN_LAT = TERM_LAT + WINDOW_LAT + UNWRAP_LAT;
  localparam int TERM_W = 18;
  localparam int SUM_W = TERM_W + 6;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int CLASS_LAT = CORDIC_LAT + 1;
  localparam int REFINE_LAT = ROTATE_LAT + 1 + SUM_LAT + CORDIC_LAT + 1;
  localparam int LATENCY = CLASS_LAT + ALIGN_LAT + REFINE_LAT;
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
  logic        [  SLOTS-1:0][       3:0] weight_table;
  logic        [  SLOTS-1:0][       3:0] weight_phasor_r;
  logic        [  SLOTS-1:0][TERM_W-1:0] term_re_r;
  logic        [  SLOTS-1:0][TERM_W-1:0] term_im_r;
  logic                                  valid_term;
  logic        [COUNT_W-1:0]             count_term;
  logic        [        6:0]             length_term;

  for (genvar i = 0; i < SLOTS; i++) begin : g_phasor
    logic signed [13:0] cos_value;
    logic signed [13:0] sin_value;

    gsv_carrier_sincos #(
        .PHASE_W(ANGLE_W)
    ) u_sincos (
        .i_clk  (i_clk),
        .i_phase(power_angle_r[i]),
        .o_cos  (cos_value),
        .o_sin  (sin_value)
    );

    always_ff @(posedge i_clk) begin
      cos_r[i]           <= cos_value;
      sin_r[i]           <= sin_value;
      weight_phasor_r[i] <= weight_table[i];
      term_re_r[i]       <= TERM_W'($signed({1'b0, weight_phasor_r[i]}) * $signed(cos_r[i]));
      term_im_r[i]       <= TERM_W'($signed({1'b0, weight_phasor_r[i]}) * $signed(sin_r[i]));
    end
  end

  gsv_carrier_delay #(
      .W(4 * SLOTS),
      .N(SINCOS_LAT)
  ) u_delay_weight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (weight_r),
      .o_data (weight_table)
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W + 7),
      .N    (TERM_LAT),
      .RESET(1'b1)
  ) u_delay_term (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_class_r, count_class_r, length_class_r}),
      .o_data ({valid_term, count_term, length_term})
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
      .i_valid (valid_term),
      .i_count (count_term),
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
  // Stage 2
  // ---------------------------------------------------------------------------
  gsv_cpe_refine #(
      .P        (P),
      .ALIGN_LAT(ALIGN_LAT)
  ) u_refine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_class_valid (valid_class_r),
      .i_class_count (count_class_r),
      .i_class_sym   (sym_class_r),
      .i_class_outer (outer_r),
      .i_length2     (length2_class_r),
      .i_stage1_valid(valid_unwrap),
      .i_stage1_count(count_unwrap),
      .i_stage1_phase(phase_unwrap),
      .i_stage1_step (step_unwrap),
      .o_valid       (o_valid),
      .o_count       (o_count),
      .o_phase       (o_phase),
      .o_step        (o_step)
  );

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
  a_term_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_term |-> (count_term >= COUNT_W'(P - 1) && count_term <= COUNT_W'(P + 1)));

endmodule
