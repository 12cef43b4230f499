// =============================================================================
// gsv_adapt_xcorr.sv : output power cross-covariance over the tap span
// =============================================================================

module gsv_adapt_xcorr
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    /* verilator lint_off UNUSEDSIGNAL */  // only the slots of the spans are read
    input logic       i_valid,
    input sym_t [P:0] i_x,
    input sym_t [P:0] i_y,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_high,
    output logic o_window
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GROUPS = (P >= 16) ? P / 16 : 1;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 0;
  localparam int LEVELS = GROUP_W;
  localparam int SPAN = XCORR_SPAN;
  localparam int LAGS = 2 * SPAN + 1;
  localparam int LAG_W = $clog2(LAGS + 1);
  localparam int WIN_LOG = XCORR_SAMPLES_LOG - GROUP_W;  // beats per window, log2
  localparam int POW_SHIFT = 2 * SYM_W - 16;
  localparam int ACC_W = 32;
  localparam int TOP_W = 16;
  localparam int ALIGN = 4;  // power, product, group sums, accumulate

  typedef logic [TOP_W-1:0] pow_t;
  typedef logic [ACC_W-1:0] word_t;
  typedef word_t [LEVELS:0][GROUPS-1:0] tree_t;

  // ---------------------------------------------------------------------------
  // Powers: X at the centre of each group, Y over the span around it
  // ---------------------------------------------------------------------------
  // Slot 16 g + 2 SPAN always holds a symbol, because a valid beat carries at least P - 1.
  logic [2*SYM_W-1:0] sq_x_re_r[GROUPS];
  logic [2*SYM_W-1:0] sq_x_im_r[GROUPS];
  logic [2*SYM_W-1:0] sq_y_re_r[GROUPS] [LAGS];
  logic [2*SYM_W-1:0] sq_y_im_r[GROUPS] [LAGS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      sq_x_re_r[g] <= (2 * SYM_W)'(i_x[16*g+SPAN].re * i_x[16*g+SPAN].re);
      sq_x_im_r[g] <= (2 * SYM_W)'(i_x[16*g+SPAN].im * i_x[16*g+SPAN].im);
      for (int k = 0; k < LAGS; k++) begin
        sq_y_re_r[g][k] <= (2 * SYM_W)'(i_y[16*g+k].re * i_y[16*g+k].re);
        sq_y_im_r[g][k] <= (2 * SYM_W)'(i_y[16*g+k].im * i_y[16*g+k].im);
      end
    end
  end

  pow_t pow_x_r[GROUPS];
  pow_t pow_y_r[GROUPS] [LAGS];

  function automatic pow_t scale(input logic [2*SYM_W-1:0] re_sq, input logic [2*SYM_W-1:0] im_sq);
    logic [2*SYM_W:0] sum;
    sum = (2 * SYM_W + 1)'(re_sq) + (2 * SYM_W + 1)'(im_sq);
    return pow_t'(sum >> POW_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      pow_x_r[g] <= scale(sq_x_re_r[g], sq_x_im_r[g]);
      for (int k = 0; k < LAGS; k++) pow_y_r[g][k] <= scale(sq_y_re_r[g][k], sq_y_im_r[g][k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Products and group sums
  // ---------------------------------------------------------------------------
  // Each product is divided by the samples of a window, so the window sum is a mean.
  // The upper places of each level stay unused.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  tree_t prod_tree_r  [LAGS];
  tree_t pow_y_tree_r [LAGS];
  tree_t pow_x_tree_r;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      pow_x_tree_r[0][g] <= word_t'(pow_x_r[g]);
      for (int k = 0; k < LAGS; k++) begin
        prod_tree_r[k][0][g]  <= word_t'(pow_x_r[g] * pow_y_r[g][k]) >> XCORR_SAMPLES_LOG;
        pow_y_tree_r[k][0][g] <= word_t'(pow_y_r[g][k]);
      end
    end
    for (int l = 1; l <= LEVELS; l++) begin
      for (int i = 0; i < (GROUPS >> l); i++) begin
        pow_x_tree_r[l][i] <= pow_x_tree_r[l-1][2*i] + pow_x_tree_r[l-1][2*i+1];
        for (int k = 0; k < LAGS; k++) begin
          prod_tree_r[k][l][i]  <= prod_tree_r[k][l-1][2*i] + prod_tree_r[k][l-1][2*i+1];
          pow_y_tree_r[k][l][i] <= pow_y_tree_r[k][l-1][2*i] + pow_y_tree_r[k][l-1][2*i+1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  word_t                    acc_prod_r[LAGS];
  word_t                    acc_y_r   [LAGS];
  word_t                    acc_x_r;
  logic  [ALIGN+LEVELS-1:0] valid_r;
  logic  [     WIN_LOG-1:0] beats_r;
  logic                     ready;
  logic                     snap_r;

  assign ready = valid_r[ALIGN+LEVELS-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      valid_r <= '0;
      beats_r <= '0;
      snap_r  <= 1'b0;
    end else begin
      valid_r <= {valid_r[ALIGN+LEVELS-2:0], i_valid};
      snap_r  <= ready && (beats_r == '1);
      if (ready) beats_r <= beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || snap_r) begin
      for (int k = 0; k < LAGS; k++) begin
        acc_prod_r[k] <= '0;
        acc_y_r[k]    <= '0;
      end
      acc_x_r <= '0;
    end else if (ready) begin
      for (int k = 0; k < LAGS; k++) begin
        acc_prod_r[k] <= acc_prod_r[k] + prod_tree_r[k][LEVELS][0];
        acc_y_r[k]    <= acc_y_r[k] + pow_y_tree_r[k][LEVELS][0];
      end
      acc_x_r <= acc_x_r + pow_x_tree_r[LEVELS][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Lag scan after each window
  // ---------------------------------------------------------------------------
  // The sums are copied at the window end and the lags are judged one per
  // cycle, |E(a b) - E(a) E(b)| against E(a) E(b) 2^-XCORR_SHIFT with a and b
  // the powers of X and of Y at the lag.
  word_t                   hold_prod_r[LAGS];
  pow_t                    hold_y_r   [LAGS];
  pow_t                    hold_x_r;
  logic        [LAG_W-1:0] lag_r;
  logic                    scan_r;
  pow_t                    pick_y;
  word_t                   pick_prod;
  word_t                   mean_r;
  word_t                   prod_r;
  logic signed [  ACC_W:0] cov_r;
  word_t                   limit_r;
  logic        [ACC_W-1:0] cov_abs_r;
  word_t                   limit_d_r;
  logic        [      2:0] stage_r;
  logic                    found_r;
  logic                    high_r;
  logic                    done_r;
  logic                    over;

  always_comb begin
    pick_y    = '0;
    pick_prod = '0;
    for (int k = 0; k < LAGS; k++) begin
      if (int'(lag_r) == k) begin
        pick_y    = hold_y_r[k];
        pick_prod = hold_prod_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_r) begin
      for (int k = 0; k < LAGS; k++) begin
        hold_prod_r[k] <= acc_prod_r[k];
        hold_y_r[k]    <= pow_t'(acc_y_r[k] >> XCORR_SAMPLES_LOG);
      end
      hold_x_r <= pow_t'(acc_x_r >> XCORR_SAMPLES_LOG);
    end
    mean_r    <= hold_x_r * pick_y;
    prod_r    <= pick_prod;
    cov_r     <= $signed({1'b0, prod_r}) - $signed({1'b0, mean_r});
    limit_r   <= mean_r >> XCORR_SHIFT;
    cov_abs_r <= cov_r[ACC_W] ? ACC_W'(-cov_r) : cov_r[ACC_W-1:0];
    limit_d_r <= limit_r;
  end

  assign over = stage_r[2] && (cov_abs_r > limit_d_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      lag_r   <= '0;
      scan_r  <= 1'b0;
      stage_r <= '0;
      found_r <= 1'b0;
      high_r  <= 1'b1;
      done_r  <= 1'b0;
    end else begin
      stage_r <= {stage_r[1:0], scan_r};
      done_r  <= 1'b0;
      if (snap_r) begin
        scan_r  <= 1'b1;
        lag_r   <= '0;
        found_r <= 1'b0;
      end else if (scan_r) begin
        if (int'(lag_r) == LAGS - 1) scan_r <= 1'b0;
        else lag_r <= lag_r + 1'b1;
      end
      if (over) found_r <= 1'b1;
      if (stage_r[2] && !stage_r[1]) begin
        high_r <= found_r || over;
        done_r <= 1'b1;
      end
    end
  end

  assign o_high   = high_r;
  assign o_window = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A restart in the first cycle of a scan ends it after one cycle. The
  // attempt starts after that restart has fallen, so disable iff cannot
  // cover it and the antecedent leaves it out.
  a_scan_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart) $rose(
      scan_r
  ) && !i_restart |-> scan_r [* LAGS] ##1 !scan_r);

  a_window_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      snap_r |=> !snap_r [* LAGS + 4]);

endmodule
