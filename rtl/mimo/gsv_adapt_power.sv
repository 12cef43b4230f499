// =============================================================================
// gsv_adapt_power.sv : normalized error power of the adaptation
// =============================================================================

module gsv_adapt_power #(
    localparam int ERR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_valid,
    input logic                               i_restart,
    input logic                               i_dd,
    input logic signed [      1:0][ERR_W-1:0] i_err_re,
    input logic signed [      1:0][ERR_W-1:0] i_err_im,
    input logic signed [      1:0][ERR_W-1:0] i_diff,
    input logic        [ERR_W-1:0]            i_rde_norm,
    input logic        [ERR_W-1:0]            i_dd_norm,

    output logic [15:0] o_power,
    output logic        o_uneven
);

  localparam int DD_SHIFT = 3;
  localparam int NORM_SHIFT = 12;
  localparam int POW_LEN = 16;
  localparam int POW_LEN_W = $clog2(POW_LEN);
  localparam int SUM_W = 16 + POW_LEN_W;

  // ---------------------------------------------------------------------------
  // Lanes: X re, X im, Y re, Y im for DD, X and Y radius differences for CMA and RDE
  // ---------------------------------------------------------------------------
  logic signed [      3:0][  ERR_W-1:0] lane;
  logic        [ERR_W-1:0]              norm;
  logic signed [      3:0][2*ERR_W-1:0] lane_prod_r;
  logic signed [      3:0][  ERR_W-1:0] lane_scaled_r;
  logic        [      3:0][2*ERR_W-1:0] lane_sq_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are below the reported LSB
  logic        [      1:0][  2*ERR_W:0] pol_pow_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      1:0][       15:0] pol_value_r;
  logic        [      4:0]              pow_valid_r;
  logic        [      4:0]              pow_dd_r;

  function automatic logic signed [ERR_W-1:0] sat_lane(input logic signed [2*ERR_W-1:0] value);
    if (value > (2 * ERR_W)'(32767)) return ERR_W'(32767);
    if (value < -(2 * ERR_W)'(32768)) return ERR_W'(-32768);
    return value[ERR_W-1:0];
  endfunction

  // 2^16 is a power equal to the symbol power
  function automatic logic [15:0] pol_value(input logic [2*ERR_W-8:0] power);
    if (power[2*ERR_W-8:16] != '0) return 16'hffff;
    return power[15:0];
  endfunction

  always_comb begin
    if (i_dd) begin
      lane[0] = $signed(i_err_re[0]) >>> DD_SHIFT;
      lane[1] = $signed(i_err_im[0]) >>> DD_SHIFT;
      lane[2] = $signed(i_err_re[1]) >>> DD_SHIFT;
      lane[3] = $signed(i_err_im[1]) >>> DD_SHIFT;
      norm    = i_dd_norm;
    end else begin
      lane[0] = i_diff[0];
      lane[1] = '0;
      lane[2] = i_diff[1];
      lane[3] = '0;
      norm    = i_rde_norm;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      lane_prod_r[k] <= (2 * ERR_W)'($signed(lane[k]) * $signed({1'b0, norm}));
      lane_scaled_r[k] <= sat_lane($signed(lane_prod_r[k]) >>> NORM_SHIFT);
      lane_sq_r[k] <= (2 * ERR_W)'($signed(lane_scaled_r[k]) * $signed(lane_scaled_r[k]));
    end
    for (int k = 0; k < 2; k++) begin
      pol_pow_r[k]   <= (2 * ERR_W + 1)'(lane_sq_r[2*k]) + (2 * ERR_W + 1)'(lane_sq_r[2*k+1]);
      pol_value_r[k] <= pol_value(pol_pow_r[k][2*ERR_W:8]);
    end
  end

  // ---------------------------------------------------------------------------
  // Mean of the last POW_LEN values of each polarization
  // ---------------------------------------------------------------------------
  // The difference of the newest and the oldest value is formed a cycle ahead, so
  // each running sum closes its loop through one add.
  logic [1:0][POW_LEN-1:0][15:0] pow_hist_r;
  logic [1:0][       16:0]       pow_diff_r;
  logic                          pow_diff_valid_r;
  logic [1:0][  SUM_W-1:0]       pow_sum_r;
  logic                          pow_fresh_r;
  logic                          window_dd_r;

  function automatic logic signed [16:0] window_step(input logic [15:0] newest,
                                                     input logic [15:0] oldest);
    return $signed({1'b0, newest}) - $signed({1'b0, oldest});
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pow_valid_r      <= '0;
      pow_dd_r         <= '0;
      pow_hist_r       <= '0;
      pow_diff_r       <= '0;
      pow_diff_valid_r <= 1'b0;
      pow_sum_r        <= '0;
      pow_fresh_r      <= 1'b1;
      window_dd_r      <= 1'b0;
    end else begin
      pow_valid_r      <= {pow_valid_r[3:0], i_valid};
      pow_dd_r         <= {pow_dd_r[3:0], i_dd};
      pow_diff_valid_r <= 1'b0;

      if (i_restart) begin
        pow_fresh_r <= 1'b1;
      end else if (pow_valid_r[4]) begin
        pow_fresh_r <= 1'b0;
        window_dd_r <= pow_dd_r[4];
        for (int k = 0; k < 2; k++) begin
          if (pow_fresh_r) begin
            pow_hist_r[k] <= {POW_LEN{pol_value_r[k]}};
          end else begin
            pow_hist_r[k] <= {pow_hist_r[k][POW_LEN-2:0], pol_value_r[k]};
            pow_diff_r[k] <= window_step(pol_value_r[k], pow_hist_r[k][POW_LEN-1]);
          end
        end
        pow_diff_valid_r <= !pow_fresh_r;
      end

      // a fresh window is loaded whole and drops a difference still in flight
      for (int k = 0; k < 2; k++) begin
        if (pow_valid_r[4] && pow_fresh_r && !i_restart) begin
          pow_sum_r[k] <= {pol_value_r[k], POW_LEN_W'(0)};
        end else if (pow_diff_valid_r) begin
          pow_sum_r[k] <= pow_sum_r[k] + SUM_W'($signed(pow_diff_r[k]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reported power: the worse polarization in DD, the mean of both otherwise
  // ---------------------------------------------------------------------------
  // DD is judged on each output alone, because one output can still decide wrong
  // while the mean of the two is under DD_THRESH. The outputs are flagged uneven
  // while the worse one reads more than twice the better one and more than
  // EVEN_FLOOR, since DD_THRESH sits near the noise of a settled output at the
  // lowest SNR and cannot refuse a lagging output at a high SNR. The radius error
  // stays on the mean, since the worse output of a settled pair at 9 dB reads
  // above the RDE threshold too often.
  localparam logic [15:0] EVEN_FLOOR = 16'd256;

  logic [15:0] worst_r;
  logic [15:0] best_r;
  logic [15:0] both_r;
  logic        report_dd_r;
  logic [15:0] power_r;
  logic        uneven_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      worst_r     <= '0;
      best_r      <= '0;
      both_r      <= '0;
      report_dd_r <= 1'b0;
      power_r     <= '0;
      uneven_r    <= 1'b0;
    end else begin
      worst_r <= 16'(((pow_sum_r[0] >= pow_sum_r[1]) ? pow_sum_r[0] : pow_sum_r[1]) >> POW_LEN_W);
      best_r <= 16'(((pow_sum_r[0] >= pow_sum_r[1]) ? pow_sum_r[1] : pow_sum_r[0]) >> POW_LEN_W);
      both_r <= 16'(((SUM_W + 1)'(pow_sum_r[0]) + (SUM_W + 1)'(pow_sum_r[1])) >> (POW_LEN_W + 1));
      report_dd_r <= window_dd_r;
      power_r <= report_dd_r ? worst_r : both_r;
      uneven_r <= report_dd_r && ({1'b0, worst_r} > {best_r, 1'b0}) && (worst_r > EVEN_FLOOR);
    end
  end

  assign o_power  = power_r;
  assign o_uneven = uneven_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Running sums: each sum plus a difference in flight equals its window.
  function automatic logic [SUM_W-1:0] window_sum(input logic [POW_LEN-1:0][15:0] values);
    window_sum = '0;
    for (int k = 0; k < POW_LEN; k++) window_sum += SUM_W'(values[k]);
  endfunction

  a_pow_sum_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pow_fresh_r |-> pow_sum_r[0] + (pow_diff_valid_r ? SUM_W'($signed(
      pow_diff_r[0]
  )) : '0) == window_sum(
      pow_hist_r[0]
  ));

  a_pow_sum_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pow_fresh_r |-> pow_sum_r[1] + (pow_diff_valid_r ? SUM_W'($signed(
      pow_diff_r[1]
  )) : '0) == window_sum(
      pow_hist_r[1]
  ));

endmodule
