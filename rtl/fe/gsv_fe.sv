// =============================================================================
// gsv_fe.sv : front end, skew, DC, Gram-Schmidt and AGC
// =============================================================================

module gsv_fe
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
  import gsv_fe_stage_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_adc_valid,
    input  logic        [2*P-1:0][ADC_W-1:0] i_adc_xi,
    input  logic        [2*P-1:0][ADC_W-1:0] i_adc_xq,
    input  logic        [2*P-1:0][ADC_W-1:0] i_adc_yi,
    input  logic        [2*P-1:0][ADC_W-1:0] i_adc_yq,
    input  logic                             i_blk_start,
    input  logic                             i_set,
    input  param_bank_t                      i_bank,
    input  fe_ctrl_t                         i_ctrl,
    output fe_status_t                       o_status,
    output sb_t                              o_sb,
    output smp_t        [2*P-1:0]            o_x,
    output smp_t        [2*P-1:0]            o_y
);

  localparam int N = 2 * P;
  localparam int LT = $clog2(N);

  // ---------------------------------------------------------------------------
  // Stage numbers, register k holds a beat k + 1 cycles after its input
  // ---------------------------------------------------------------------------
  localparam int ST_S1 = 5;
  localparam int ST_DC_SUM = ST_S1 + LT;
  localparam int ST_GSOP_SUM = 11 + LT;
  localparam int ST_AGC_SUM = 14 + LT;
  localparam int ST_POWER_SUM = 2 + LT;
  localparam int ST_OUT = 12;
  localparam int DEPTH = ST_AGC_SUM + 1;
  /* verilator lint_off UNUSEDPARAM */  // read through the instance by the integration
  localparam int LATENCY = ST_OUT + 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Input register, zeros for a beat without ADC data
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][N-1:0][ADC_W-1:0] x_r;
  fe_beat_t beat_r[DEPTH];
  fe_beat_t beat_in;
  logic gap_r;

  always_comb begin
    beat_in.valid      = i_adc_valid;
    beat_in.blk_start  = i_blk_start;
    beat_in.set        = i_set;
    beat_in.hold       = i_ctrl.hold;
    beat_in.dc_en      = i_ctrl.dc_en;
    beat_in.gsop_en    = i_ctrl.gsop_en;
    beat_in.agc_en     = i_ctrl.agc_en;
    beat_in.gsop_shift = i_ctrl.gsop_shift;
    beat_in.agc_shift  = i_ctrl.agc_shift;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_adc_valid) x_r <= '0;
    else x_r <= {i_adc_yq, i_adc_yi, i_adc_xq, i_adc_xi};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DEPTH; k++) beat_r[k] <= '0;
      gap_r <= 1'b0;
    end else begin
      beat_r[0] <= beat_in;
      for (int k = 1; k < DEPTH; k++) beat_r[k] <= beat_r[k-1];
      gap_r <= !i_adc_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Skew and DC, per lane
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][N-1:0][S1_W-1:0] s1;
  logic [LANES-1:0][N-1:0][S1_W-1:0] s2;
  logic [3:0] dc_shift;

  assign dc_shift = i_bank[beat_r[ST_DC_SUM].set].dc_shift;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    gsv_fe_skew #(
        .P(P)
    ) u_skew (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_skew (i_bank[i_set].skew[lane]),
        .i_x    (x_r[lane]),
        .o_s1   (s1[lane])
    );

    gsv_fe_dc #(
        .P(P)
    ) u_dc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_s1   (s1[lane]),
        .i_upd  (beat_r[ST_DC_SUM].valid && !beat_r[ST_DC_SUM].hold),
        .i_en   (beat_r[ST_DC_SUM].dc_en),
        .i_shift(dc_shift),
        .o_s2   (s2[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Gram-Schmidt, AGC and block power, per polarization
  // ---------------------------------------------------------------------------
  logic [1:0][N-1:0][S1_W-1:0] gs_i;
  logic [1:0][N-1:0][S1_W-1:0] gs_q;
  logic [1:0][N-1:0][OUT_W-1:0] out_i;
  logic [1:0][N-1:0][OUT_W-1:0] out_q;
  logic [1:0][15:0] gain;
  logic [1:0][POWER_W-1:0] power;
  logic [1:0] power_valid;
  logic [POWER_W-1:0] agc_target;

  assign agc_target = i_bank[beat_r[ST_AGC_SUM].set].agc_target;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    gsv_fe_gsop #(
        .P(P)
    ) u_gsop (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_i    (s2[2*pol]),
        .i_q    (s2[2*pol+1]),
        .i_upd  (beat_r[ST_GSOP_SUM].valid && !beat_r[ST_GSOP_SUM].hold),
        .i_en   (beat_r[ST_GSOP_SUM].gsop_en),
        .i_shift(beat_r[ST_GSOP_SUM].gsop_shift),
        .o_i    (gs_i[pol]),
        .o_q    (gs_q[pol])
    );

    gsv_fe_agc #(
        .P(P)
    ) u_agc (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_i     (gs_i[pol]),
        .i_q     (gs_q[pol]),
        .i_upd   (beat_r[ST_AGC_SUM].valid && !beat_r[ST_AGC_SUM].hold),
        .i_en    (beat_r[ST_AGC_SUM].agc_en),
        .i_shift (beat_r[ST_AGC_SUM].agc_shift),
        .i_target(agc_target),
        .o_i     (out_i[pol]),
        .o_q     (out_q[pol]),
        .o_gain  (gain[pol])
    );

    gsv_fe_power #(
        .P(P)
    ) u_power (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_xi       (x_r[2*pol]),
        .i_xq       (x_r[2*pol+1]),
        .i_blk_start(beat_r[ST_POWER_SUM].blk_start),
        .o_power    (power[pol]),
        .o_valid    (power_valid[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_sb.valid     = beat_r[ST_OUT].valid;
    o_sb.blk_start = beat_r[ST_OUT].blk_start;
    o_sb.set       = beat_r[ST_OUT].set;
    for (int n = 0; n < N; n++) begin
      o_x[n].re = out_i[0][n];
      o_x[n].im = out_q[0][n];
      o_y[n].re = out_i[1][n];
      o_y[n].im = out_q[1][n];
    end
  end

  always_comb begin
    o_status.power_valid = power_valid[0];
    o_status.power_x     = power[0];
    o_status.power_y     = power[1];
    o_status.agc_gain_x  = gain[0];
    o_status.agc_gain_y  = gain[1];
    o_status.adc_gap     = gap_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_sb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_status.power_valid, o_status.adc_gap}
  ));
  a_power_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_valid[0] == power_valid[1]);
  a_reset_flushes :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sb.valid);

endmodule
