// =============================================================================
// gsv_cpe_refine.sv : decision-directed second stage of one polarization
// =============================================================================

module gsv_cpe_refine
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P         = 16,
    parameter int ALIGN_LAT = 60
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_class_valid,
    input  logic [$clog2(P + 2)-1:0]       i_class_count,
    input  sym_t [              P:0]       i_class_sym,
    input  logic [              P:0]       i_class_outer,
    input  logic [              6:0]       i_length2,
    input  logic                           i_stage1_valid,
    input  logic [$clog2(P + 2)-1:0]       i_stage1_count,
    input  logic [              P:0][15:0] i_stage1_phase,
    input  logic [              P:0][ 1:0] i_stage1_step,
    output logic                           o_valid,
    output logic [$clog2(P + 2)-1:0]       o_count,
    output logic [              P:0][15:0] o_phase,
    output logic [              P:0][ 1:0] o_step
);

  // ALIGN_LAT is the delay from the class stream to the stage 1 phases of the
  // same beat. Both streams are taken LAG positions back, so that the window
  // ahead of every symbol has been summed by the time its phase is known.

  // ---------------------------------------------------------------------------
  // Sizes and latencies
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ANGLE_W = 16;
  localparam int CORDIC_LAT = ANGLE_W + 1;
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int SUM_LAT = 1 + PREFIX_LAT + 3;
  localparam int WINDOW2_LAT = SUM_LAT + CORDIC_LAT;
  localparam int LAG = MAX_WIN / 2;
  localparam int TERM2_W = SYM_W + 2;
  localparam int SUM2_W = TERM2_W + 7;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = ROTATE_LAT + 1 + WINDOW2_LAT + 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Symbols and classes LAG positions back, aligned with stage 1
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sym_t sym;
    logic outer;
  } lag_sym_t;

  lag_sym_t [    SLOTS-1:0] class_sym;
  lag_sym_t [    SLOTS-1:0] lag_sym_r;
  lag_sym_t [    SLOTS-1:0] lag_sym_stage2;
  /* verilator lint_off UNUSEDSIGNAL */  // only the lagged slots are read
  lag_sym_t [LAG+SLOTS-1:0] lag_sym_window;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < SLOTS; i++)
    class_sym[i] = '{sym: i_class_sym[i], outer: i_class_outer[i]};
  end

  gsv_slot_window #(
      .P(P),
      .H(LAG),
      .W($bits(lag_sym_t))
  ) u_lag_sym (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_class_valid),
      .i_count (i_class_count),
      .i_data  (class_sym),
      .o_window(lag_sym_window)
  );

  always_ff @(posedge i_clk) lag_sym_r <= lag_sym_window[SLOTS-1:0];

  gsv_carrier_delay #(
      .W(SLOTS * $bits(lag_sym_t)),
      .N(ALIGN_LAT - 1)
  ) u_delay_lag_sym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (lag_sym_r),
      .o_data (lag_sym_stage2)
  );

  // ---------------------------------------------------------------------------
  // Rotation by the stage 1 phase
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
        .i_phase(i_stage1_phase[i]),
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
      .N(ROTATE_LAT)
  ) u_delay_outer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (outer_stage2),
      .o_data (outer_rot)
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (ROTATE_LAT),
      .RESET(1'b1)
  ) u_delay_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({i_stage1_valid, i_stage1_count}),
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
      .N    (ALIGN_LAT + ROTATE_LAT + 1),
      .RESET(1'b1)
  ) u_delay_length2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_length2),
      .o_data (length2_error)
  );

  // ---------------------------------------------------------------------------
  // Stage 2 window and angle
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

  lag_phase_t [    SLOTS-1:0] stage1_phase;
  /* verilator lint_off UNUSEDSIGNAL */  // only the lagged slots are read
  lag_phase_t [LAG+SLOTS-1:0] lag_phase_window;
  /* verilator lint_on UNUSEDSIGNAL */
  lag_phase_t [    SLOTS-1:0] lag_phase_r;
  lag_phase_t [    SLOTS-1:0] lag_phase_stage2;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      stage1_phase[i] = '{phase: i_stage1_phase[i], step: i_stage1_step[i]};
    end
  end

  gsv_slot_window #(
      .P(P),
      .H(LAG),
      .W($bits(lag_phase_t))
  ) u_lag_phase (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_stage1_valid),
      .i_count (i_stage1_count),
      .i_data  (stage1_phase),
      .o_window(lag_phase_window)
  );

  always_ff @(posedge i_clk) lag_phase_r <= lag_phase_window[SLOTS-1:0];

  gsv_carrier_delay #(
      .W(SLOTS * $bits(lag_phase_t)),
      .N(ROTATE_LAT + 1 + WINDOW2_LAT - 1)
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
  a_refine_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refine_valid[0] == valid_refine);
  a_stage_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_refine |-> count_refine >= COUNT_W'(P - 1));
  a_length2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_error_r |-> !$isunknown(
      length2_error
  ));
  a_stage1_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage1_valid |-> (i_stage1_count >= COUNT_W'(P - 1) && i_stage1_count <= COUNT_W'(P + 1)));

endmodule
