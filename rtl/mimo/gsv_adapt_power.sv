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

    output logic [15:0] o_mean
);

  localparam int DD_SHIFT = 3;
  localparam int NORM_SHIFT = 12;
  localparam int POW_LEN = 16;
  localparam int POW_LEN_W = $clog2(POW_LEN);

  // ---------------------------------------------------------------------------
  // Lanes: X re, X im, Y re, Y im for DD, X and Y radius differences for CMA and RDE
  // ---------------------------------------------------------------------------
  logic signed [        3:0][  ERR_W-1:0] lane;
  logic        [  ERR_W-1:0]              norm;
  logic signed [        3:0][2*ERR_W-1:0] lane_prod_r;
  logic signed [        3:0][  ERR_W-1:0] lane_scaled_r;
  logic        [        3:0][2*ERR_W-1:0] lane_sq_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are below the reported LSB
  logic        [2*ERR_W+1:0]              beat_pow_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        1:0][  2*ERR_W:0] pol_pow_r;
  logic        [        4:0]              pow_valid_r;
  logic        [       15:0]              beat_pow_sat;

  function automatic logic signed [ERR_W-1:0] sat_lane(input logic signed [2*ERR_W-1:0] value);
    if (value > (2 * ERR_W)'(32767)) return ERR_W'(32767);
    if (value < -(2 * ERR_W)'(32768)) return ERR_W'(-32768);
    return value[ERR_W-1:0];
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
    pol_pow_r[0] <= (2 * ERR_W + 1)'(lane_sq_r[0]) + (2 * ERR_W + 1)'(lane_sq_r[1]);
    pol_pow_r[1] <= (2 * ERR_W + 1)'(lane_sq_r[2]) + (2 * ERR_W + 1)'(lane_sq_r[3]);
    beat_pow_r   <= (2 * ERR_W + 2)'(pol_pow_r[0]) + (2 * ERR_W + 2)'(pol_pow_r[1]);
  end

  // mean of the two polarizations, 2^16 is a power equal to the symbol power
  assign beat_pow_sat = (beat_pow_r[2*ERR_W+1:9] > (2 * ERR_W - 7)'(16'hffff)) ? 16'hffff :
                        beat_pow_r[24:9];

  // ---------------------------------------------------------------------------
  // Mean of the last POW_LEN beat values
  // ---------------------------------------------------------------------------
  // The difference of the newest and the oldest value is formed a cycle ahead, so
  // the running sum closes its loop through one add.
  logic        [   POW_LEN-1:0][15:0] pow_hist_r;
  logic signed [          16:0]       pow_diff_r;
  logic                               pow_diff_valid_r;
  logic        [15+POW_LEN_W:0]       pow_sum_r;
  logic                               pow_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pow_valid_r      <= '0;
      pow_hist_r       <= '0;
      pow_diff_r       <= '0;
      pow_diff_valid_r <= 1'b0;
      pow_sum_r        <= '0;
      pow_fresh_r      <= 1'b1;
    end else begin
      pow_valid_r      <= {pow_valid_r[3:0], i_valid};
      pow_diff_valid_r <= 1'b0;

      if (i_restart) begin
        pow_fresh_r <= 1'b1;
      end else if (pow_valid_r[4]) begin
        pow_fresh_r <= 1'b0;
        if (pow_fresh_r) begin
          pow_hist_r <= {POW_LEN{beat_pow_sat}};
        end else begin
          pow_hist_r <= {pow_hist_r[POW_LEN-2:0], beat_pow_sat};
          pow_diff_r <= $signed({1'b0, beat_pow_sat}) - $signed({1'b0, pow_hist_r[POW_LEN-1]});
          pow_diff_valid_r <= 1'b1;
        end
      end

      // a fresh window is loaded whole and drops a difference still in flight
      if (pow_valid_r[4] && pow_fresh_r && !i_restart) begin
        pow_sum_r <= {beat_pow_sat, POW_LEN_W'(0)};
      end else if (pow_diff_valid_r) begin
        pow_sum_r <= pow_sum_r + (16 + POW_LEN_W)'(pow_diff_r);
      end
    end
  end

  assign o_mean = pow_sum_r[15+POW_LEN_W:POW_LEN_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Running sum: the sum plus a difference in flight equals the window.
  a_pow_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pow_fresh_r |-> pow_sum_r + (pow_diff_valid_r ? (16 + POW_LEN_W)'(pow_diff_r) : '0) ==
      window_sum(
      pow_hist_r
  ));

  function automatic logic [15+POW_LEN_W:0] window_sum(input logic [POW_LEN-1:0][15:0] values);
    window_sum = '0;
    for (int k = 0; k < POW_LEN; k++) window_sum += (16 + POW_LEN_W)'(values[k]);
  endfunction

endmodule
