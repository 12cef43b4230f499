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
    input logic [RATIO_W-1:0] i_ratio,  // ring ratio code, 64 in QPSK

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
  localparam int TAKES = (P >= 16) ? XCORR_TAKES : 1;  // one take below 16 slots
  localparam int LEAVES = GROUPS * TAKES;
  localparam int LEVELS = $clog2(LEAVES);
  localparam int SPAN = XCORR_SPAN;
  localparam int LAGS = 2 * SPAN + 1;
  localparam int Y_SLOTS = 2 * (TAKES - 1) + LAGS;
  localparam int LAG_W = $clog2(LAGS + 1);
  localparam int WIN_LOG = XCORR_SAMPLES_LOG - LEVELS;  // beats per window, log2
  localparam int POW_SHIFT = 2 * SYM_W - 16;
  localparam int ACC_W = 32;
  localparam int TOP_W = 16;
  localparam int LEAF_W = 2 * TOP_W - XCORR_SAMPLES_LOG;
  localparam int PROD_W = LEAF_W + LEVELS;
  localparam int SUM_W = TOP_W + LEVELS;
  localparam int ALIGN = 4;  // power, product, tree, accumulate
  localparam int CAP_W = 16;  // rise cap, fraction of E(a) E(b)

  typedef logic [TOP_W-1:0] pow_t;
  typedef logic [ACC_W-1:0] word_t;
  typedef logic [LEVELS:0][LEAVES-1:0][PROD_W-1:0] prod_tree_t;
  typedef logic [LEVELS:0][LEAVES-1:0][SUM_W-1:0] sum_tree_t;

  // ---------------------------------------------------------------------------
  // Powers: X at every second slot from 16 g + SPAN, Y over the spans around them
  // ---------------------------------------------------------------------------
  // From P = 16 on, slot 16 g + Y_SLOTS - 1 always holds a symbol, because a valid beat carries
  // at least P - 1.
  logic [2*SYM_W-1:0] sq_x_re_r[GROUPS][  TAKES];
  logic [2*SYM_W-1:0] sq_x_im_r[GROUPS][  TAKES];
  logic [2*SYM_W-1:0] sq_y_re_r[GROUPS][Y_SLOTS];
  logic [2*SYM_W-1:0] sq_y_im_r[GROUPS][Y_SLOTS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < TAKES; i++) begin
        sq_x_re_r[g][i] <= (2 * SYM_W)'(i_x[16*g+SPAN+2*i].re * i_x[16*g+SPAN+2*i].re);
        sq_x_im_r[g][i] <= (2 * SYM_W)'(i_x[16*g+SPAN+2*i].im * i_x[16*g+SPAN+2*i].im);
      end
      for (int s = 0; s < Y_SLOTS; s++) begin
        sq_y_re_r[g][s] <= (2 * SYM_W)'(i_y[16*g+s].re * i_y[16*g+s].re);
        sq_y_im_r[g][s] <= (2 * SYM_W)'(i_y[16*g+s].im * i_y[16*g+s].im);
      end
    end
  end

  pow_t pow_x_r[GROUPS][  TAKES];
  pow_t pow_y_r[GROUPS][Y_SLOTS];

  function automatic pow_t scale(input logic [2*SYM_W-1:0] re_sq, input logic [2*SYM_W-1:0] im_sq);
    logic [2*SYM_W:0] sum;
    sum = (2 * SYM_W + 1)'(re_sq) + (2 * SYM_W + 1)'(im_sq);
    return pow_t'(sum >> POW_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < TAKES; i++) pow_x_r[g][i] <= scale(sq_x_re_r[g][i], sq_x_im_r[g][i]);
      for (int s = 0; s < Y_SLOTS; s++) pow_y_r[g][s] <= scale(sq_y_re_r[g][s], sq_y_im_r[g][s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Products and tree sums
  // ---------------------------------------------------------------------------
  // Leaf g TAKES + i holds take i of group g. Each product is divided by the
  // samples of a window, so the window sum is a mean. The upper places of
  // each level stay unused.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  prod_tree_t prod_tree_r  [LAGS];
  sum_tree_t  pow_y_tree_r [LAGS];
  sum_tree_t  pow_x_tree_r;
  prod_tree_t sq_x_tree_r;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < TAKES; i++) begin
        pow_x_tree_r[0][g*TAKES+i] <= SUM_W'(pow_x_r[g][i]);
        sq_x_tree_r[0][g*TAKES+i] <=
            PROD_W'(word_t'(pow_x_r[g][i] * pow_x_r[g][i]) >> XCORR_SAMPLES_LOG);
        for (int k = 0; k < LAGS; k++) begin
          prod_tree_r[k][0][g*TAKES+i] <=
              PROD_W'(word_t'(pow_x_r[g][i] * pow_y_r[g][2*i+k]) >> XCORR_SAMPLES_LOG);
          pow_y_tree_r[k][0][g*TAKES+i] <= SUM_W'(pow_y_r[g][2*i+k]);
        end
      end
    end
    for (int l = 1; l <= LEVELS; l++) begin
      for (int n = 0; n < (LEAVES >> l); n++) begin
        pow_x_tree_r[l][n] <= pow_x_tree_r[l-1][2*n] + pow_x_tree_r[l-1][2*n+1];
        sq_x_tree_r[l][n]  <= sq_x_tree_r[l-1][2*n] + sq_x_tree_r[l-1][2*n+1];
        for (int k = 0; k < LAGS; k++) begin
          prod_tree_r[k][l][n]  <= prod_tree_r[k][l-1][2*n] + prod_tree_r[k][l-1][2*n+1];
          pow_y_tree_r[k][l][n] <= pow_y_tree_r[k][l-1][2*n] + pow_y_tree_r[k][l-1][2*n+1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  word_t                    acc_prod_r [LAGS];
  word_t                    acc_y_r    [LAGS];
  word_t                    acc_x_r;
  word_t                    acc_sq_x_r;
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
      acc_x_r    <= '0;
      acc_sq_x_r <= '0;
    end else if (ready) begin
      for (int k = 0; k < LAGS; k++) begin
        acc_prod_r[k] <= acc_prod_r[k] + word_t'(prod_tree_r[k][LEVELS][0]);
        acc_y_r[k]    <= acc_y_r[k] + word_t'(pow_y_tree_r[k][LEVELS][0]);
      end
      acc_x_r    <= acc_x_r + word_t'(pow_x_tree_r[LEVELS][0]);
      acc_sq_x_r <= acc_sq_x_r + word_t'(sq_x_tree_r[LEVELS][0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Rise allowance
  // ---------------------------------------------------------------------------
  // Headers and pilots are outer on both outputs at once and raise the
  // covariance. With a fraction f of at most 0.3 of the samples of a window
  // on them, the rise stays within f (1 - f) d^2 E(a) E(b) <= 7/32 d^2 E(a) E(b),
  // with d = (r^2 - 1) / (r^2 + 1) at ring ratio r, and within var(a) / 4, so
  // a rise counts only beyond the smaller of the two. A mix of the two
  // sub-Gaussian sources lowers the covariance instead, and a source on both
  // outputs raises it by the whole variance. The rings of QPSK coincide, so
  // its code of 64 gives no allowance.
  function automatic logic [CAP_W-1:0] rise_cap(input int code);
    longint square;
    longint gap;
    longint sum;
    square = longint'(code) * code;
    if (square <= 4096) return '0;
    gap = square - 4096;
    sum = square + 4096;
    return CAP_W'((7 * gap * gap * (longint'(1) << CAP_W)) / (32 * sum * sum));
  endfunction

  typedef logic [CAP_W-1:0] cap_t;
  localparam int CODES = 1 << RATIO_W;

  function automatic cap_t [CODES-1:0] cap_table();
    cap_t [CODES-1:0] table_out;
    for (int code = 0; code < CODES; code++) table_out[code] = rise_cap(code);
    return table_out;
  endfunction

  localparam cap_t [CODES-1:0] RISE_CAP = cap_table();

  cap_t cap_frac_r;

  always_ff @(posedge i_clk) cap_frac_r <= RISE_CAP[i_ratio];

  // The variance of a window is formed from its sums at the window end and
  // is ready when the first lag reaches the rise.
  pow_t                  mean_x_snap;
  word_t                 mean_x2_r;
  word_t                 hold_sq_x_r;
  logic signed [ACC_W:0] var_x_r;
  word_t                 var_quarter_r;

  assign mean_x_snap = pow_t'(acc_x_r >> XCORR_SAMPLES_LOG);

  always_ff @(posedge i_clk) begin
    if (snap_r) begin
      mean_x2_r   <= mean_x_snap * mean_x_snap;
      hold_sq_x_r <= acc_sq_x_r;
    end
    var_x_r       <= $signed({1'b0, hold_sq_x_r}) - $signed({1'b0, mean_x2_r});
    var_quarter_r <= var_x_r[ACC_W] ? '0 : var_x_r[ACC_W-1:0] >> 2;
  end

  // ---------------------------------------------------------------------------
  // Lag scan after each window
  // ---------------------------------------------------------------------------
  // The sums are copied at the window end and the lags are judged one per
  // cycle, with a and b the powers of X and of Y at the lag. A fall
  // E(a) E(b) - E(a b) and a rise E(a b) - E(a) E(b) less the allowance are
  // each compared with E(a) E(b) 2^-XCORR_SHIFT.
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
  word_t                   cap_r;
  word_t                   fall_r;
  logic signed [ACC_W+1:0] rise_r;
  logic signed [  ACC_W:0] cov_d_r;
  logic        [  ACC_W:0] bound_r;
  word_t                   limit_d_r;
  logic        [      2:0] stage_r;
  logic                    found_r;
  logic                    high_r;
  logic                    done_r;
  logic                    over;
  logic                    over_fall;
  logic                    over_rise;
  logic                    over_cap;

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
      hold_x_r <= mean_x_snap;
    end
    mean_r    <= hold_x_r * pick_y;
    prod_r    <= pick_prod;
    cov_r     <= $signed({1'b0, prod_r}) - $signed({1'b0, mean_r});
    limit_r   <= mean_r >> XCORR_SHIFT;
    cap_r     <= (mean_r >> CAP_W) * cap_frac_r;
    fall_r    <= cov_r[ACC_W] ? ACC_W'(-cov_r) : '0;
    rise_r    <= (ACC_W + 2)'(cov_r) - $signed({2'b00, var_quarter_r});
    cov_d_r   <= cov_r;
    bound_r   <= {1'b0, limit_r} + {1'b0, cap_r};
    limit_d_r <= limit_r;
  end

  assign over_fall = fall_r > limit_d_r;
  assign over_rise = !rise_r[ACC_W+1] && (rise_r[ACC_W:0] > {1'b0, limit_d_r});
  assign over_cap  = !cov_d_r[ACC_W] && ({1'b0, cov_d_r[ACC_W-1:0]} > bound_r);
  assign over      = stage_r[2] && (over_fall || over_rise || over_cap);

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

  if (P > 16 && P % 16 != 0) begin : g_groups
    $error("the spans need whole groups of 16 slots");
  end

endmodule
