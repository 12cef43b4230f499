// =============================================================================
// gsv_foe_est.sv : fourth-power differential sum of one beat
// =============================================================================

module gsv_foe_est
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic     [     $clog2(P + 2)-1:0] i_count,
    input  sym_t     [                   P:0] i_x,
    input  sym_t     [                   P:0] i_y,
    input  logic     [          RADIUS_W-1:0] i_thresh,
    input  logic                              i_qpsk,
    input  foe_lag_e                          i_lag,
    output logic                              o_valid,
    output logic     [     $clog2(P + 2)-1:0] o_count,
    output logic     [14+$clog2(2*(P+1))-1:0] o_re,
    output logic     [14+$clog2(2*(P+1))-1:0] o_im
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ANGLE_W = 16;
  localparam int MAG_W = SYM_W + 1;
  localparam int CORDIC_LAT = ANGLE_W + 1;
  localparam int WEIGHT_W = MAG_W + 1;
  localparam int TERM_W = 14;
  localparam int LEAVES = 2 * SLOTS;
  localparam int TREE_LAT = $clog2(LEAVES);
  localparam int SUM_W = TERM_W + TREE_LAT;
  localparam int H = FOE_LAG_MAX;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = CORDIC_LAT + 5 + SINCOS_LAT + TREE_LAT;
  /* verilator lint_on UNUSEDPARAM */

  // CORDIC magnitude gain, 2^14 x 1.646760
  localparam logic [15:0] CORDIC_GAIN = 16'd26980;

  typedef struct packed {
    logic [ANGLE_W-1:0] angle;
    logic [MAG_W-1:0]   mag;
  } point_t;

  // ---------------------------------------------------------------------------
  // Threshold in CORDIC scale
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // fraction of the scaled threshold
  logic [RADIUS_W+15:0] thresh_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      MAG_W:0] thresh_r;
  logic                 qpsk_r;

  assign thresh_product = i_thresh * CORDIC_GAIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thresh_r <= '0;
      qpsk_r   <= 1'b0;
    end else begin
      thresh_r <= thresh_product[RADIUS_W+15:14];
      qpsk_r   <= i_qpsk;
    end
  end

  // ---------------------------------------------------------------------------
  // Angle and magnitude per symbol
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][1:0][ANGLE_W-1:0] angle;
  logic [  SLOTS-1:0][1:0][  MAG_W-1:0] mag;
  /* verilator lint_off UNUSEDSIGNAL */  // one valid is checked against the delay line
  logic [  SLOTS-1:0][1:0]              cordic_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 valid_cordic;
  logic [COUNT_W-1:0]                   count_cordic;

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    for (genvar pol = 0; pol < 2; pol++) begin : g_pol
      gsv_cordic #(
          .IN_W   (SYM_W),
          .ANGLE_W(ANGLE_W),
          .MAG_W  (MAG_W)
      ) u_cordic (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(i_valid),
          .i_re   (pol == 0 ? i_x[i].re : i_y[i].re),
          .i_im   (pol == 0 ? i_x[i].im : i_y[i].im),
          .o_valid(cordic_valid[i][pol]),
          .o_angle(angle[i][pol]),
          .o_mag  (mag[i][pol])
      );
    end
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

  // ---------------------------------------------------------------------------
  // Ring class and fourth-power angle
  // ---------------------------------------------------------------------------
  // Symbols not classed inner turn by pi/4, which adds half a turn after x4.
  point_t [        1:0][SLOTS-1:0] point_r;
  logic                            valid_point_r;
  logic   [COUNT_W-1:0]            count_point_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < SLOTS; i++) begin
        point_r[pol][i].angle <= (angle[i][pol] << 2) +
            ((qpsk_r || (MAG_W + 1)'(mag[i][pol]) >= thresh_r) ? ANGLE_W'(1 << (ANGLE_W - 1)) : '0);
        point_r[pol][i].mag <= mag[i][pol];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_point_r <= 1'b0;
      count_point_r <= '0;
    end else begin
      valid_point_r <= valid_cordic;
      count_point_r <= count_cordic;
    end
  end

  // ---------------------------------------------------------------------------
  // Differential angle and amplitude weight
  // ---------------------------------------------------------------------------
  logic [1:0][SLOTS-1:0][ ANGLE_W-1:0] delta_r;
  logic [1:0][SLOTS-1:0][WEIGHT_W-1:0] weight_r;
  logic                                valid_delta_r;

  for (genvar pol = 0; pol < 2; pol++) begin : g_window
    point_t [H+SLOTS-1:0] window;

    gsv_slot_window #(
        .P(P),
        .H(H),
        .W($bits(point_t))
    ) u_window (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_point_r),
        .i_count (count_point_r),
        .i_data  (point_r[pol]),
        .o_window(window)
    );

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < SLOTS; i++) begin
        point_t back;
        case (i_lag)
          FOE_LAG_4: back = window[H+i-4];
          FOE_LAG_8: back = window[H+i-8];
          default:   back = window[H+i-1];
        endcase
        delta_r[pol][i] <= window[H+i].angle - back.angle;
        if (COUNT_W'(i) < count_point_r) begin
          weight_r[pol][i] <= WEIGHT_W'(window[H+i].mag) + WEIGHT_W'(back.mag);
        end else begin
          weight_r[pol][i] <= '0;
        end
      end
    end
  end

  logic [COUNT_W-1:0] count_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_delta_r <= 1'b0;
      count_delta_r <= '0;
    end else begin
      valid_delta_r <= valid_point_r;
      count_delta_r <= count_point_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit phasor
  // ---------------------------------------------------------------------------
  logic signed [LEAVES-1:0][        13:0] cos_r;
  logic signed [LEAVES-1:0][        13:0] sin_r;
  logic        [LEAVES-1:0][WEIGHT_W-1:0] weight_table;
  logic        [LEAVES-1:0][WEIGHT_W-1:0] weight_phasor_r;

  gsv_carrier_delay #(
      .W(LEAVES * WEIGHT_W),
      .N(SINCOS_LAT)
  ) u_delay_weight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (weight_r),
      .o_data (weight_table)
  );

  for (genvar n = 0; n < LEAVES; n++) begin : g_phasor
    logic signed [13:0] cos_value;
    logic signed [13:0] sin_value;

    gsv_carrier_sincos #(
        .PHASE_W(ANGLE_W)
    ) u_sincos (
        .i_clk  (i_clk),
        .i_phase(delta_r[n/SLOTS][n%SLOTS]),
        .o_cos  (cos_value),
        .o_sin  (sin_value)
    );

    always_ff @(posedge i_clk) begin
      cos_r[n]           <= cos_value;
      sin_r[n]           <= sin_value;
      weight_phasor_r[n] <= weight_table[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted terms
  // ---------------------------------------------------------------------------
  localparam int PROD_W = WEIGHT_W + 1 + 14;

  logic signed [LEAVES-1:0][PROD_W-1:0] prod_re_r;
  logic signed [LEAVES-1:0][PROD_W-1:0] prod_im_r;
  logic signed [LEAVES-1:0][TERM_W-1:0] term_re_r;
  logic signed [LEAVES-1:0][TERM_W-1:0] term_im_r;

  function automatic logic signed [TERM_W-1:0] round_term(logic signed [PROD_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */  // fraction bits dropped after rounding
    logic signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = value + PROD_W'(1 << 13);
    return rounded[14+:TERM_W];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LEAVES; n++) begin
      prod_re_r[n] <= $signed({1'b0, weight_phasor_r[n]}) * $signed(cos_r[n]);
      prod_im_r[n] <= $signed({1'b0, weight_phasor_r[n]}) * $signed(sin_r[n]);
      term_re_r[n] <= round_term(prod_re_r[n]);
      term_im_r[n] <= round_term(prod_im_r[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------
  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (TERM_W),
      .OUT_W(SUM_W)
  ) u_tree_re (
      .i_clk(i_clk),
      .i_in (term_re_r),
      .o_sum(o_re)
  );

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (TERM_W),
      .OUT_W(SUM_W)
  ) u_tree_im (
      .i_clk(i_clk),
      .i_in (term_im_r),
      .o_sum(o_im)
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (3 + SINCOS_LAT + TREE_LAT),
      .RESET(1'b1)
  ) u_delay_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_delta_r, count_delta_r}),
      .o_data ({o_valid, o_count})
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_cordic_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_valid[0][0] == valid_cordic);
  a_lag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lag inside {FOE_LAG_1, FOE_LAG_4, FOE_LAG_8});

endmodule
