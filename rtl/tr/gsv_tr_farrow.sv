// =============================================================================
// gsv_tr_farrow.sv : cubic Lagrange Farrow interpolator
// =============================================================================

module gsv_tr_farrow
  import gsv_pkg::*;
#(
    parameter int P = 16,
    parameter int MU_W = 10
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  smp_t [2*P+3:0]           i_win_x,
    input  smp_t [2*P+3:0]           i_win_y,
    input  logic [  2*P:0][     1:0] i_base,
    input  logic [  2*P:0][MU_W-1:0] i_mu,
    output smp_t [  2*P:0]           o_x,
    output smp_t [  2*P:0]           o_y
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OUT_N = 2 * P + 1;
  localparam int WIN_N = 2 * P + 4;
  localparam int BASE_N = 2 * P + 1;
  localparam int COMP = 4;
  localparam int GUARD = 4;
  localparam int MU6_W = MU_W + 1;
  localparam int MU6_FRAC = MU_W + 3;
  localparam int A1_W = SMP_W + 4;
  localparam int A2_W = SMP_W + 2;
  localparam int A3_W = SMP_W + 3;
  localparam int P3_W = A3_W + MU_W + 1;
  localparam int U_W = A2_W + GUARD + 3;
  localparam int P2_W = U_W + MU_W + 1;
  localparam int V_W = U_W + 2;
  localparam int P1_W = V_W + MU6_W + 1;
  localparam int Y_W = SMP_W + 3;
  /* verilator lint_off UNUSEDPARAM */  // read by the caller
  localparam int LEAD = 2;
  localparam int LATENCY = 7;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic signed [SMP_W-1:0] real_t;

  typedef logic signed [SMP_W:0] sum11_t;
  typedef logic signed [SMP_W+1:0] sum12_t;
  typedef logic signed [A1_W-1:0] a1_t;
  typedef logic signed [A2_W-1:0] a2_t;
  typedef logic signed [P3_W-1:0] p3_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [P2_W-1:0] p2_t;
  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [P1_W-1:0] p1_t;

  typedef struct packed {
    logic signed [SMP_W-1:0] x0;
    logic signed [A1_W-1:0]  a1;
    logic signed [A2_W-1:0]  a2;
    logic signed [A3_W-1:0]  a3;
  } coef_t;

  // ---------------------------------------------------------------------------
  // Real components, X re, X im, Y re, Y im
  // ---------------------------------------------------------------------------
  real_t [COMP-1:0][WIN_N-1:0] win;

  always_comb begin
    for (int i = 0; i < WIN_N; i++) begin
      win[0][i] = i_win_x[i].re;
      win[1][i] = i_win_x[i].im;
      win[2][i] = i_win_y[i].re;
      win[3][i] = i_win_y[i].im;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficients per basepoint, two stages
  // ---------------------------------------------------------------------------
  // Base j holds basepoint j - 1, whose taps are window entries j to j + 3.
  localparam int E_W = SMP_W + 2;

  sum11_t [COMP-1:0][BASE_N-1:0] outer_diff_r;
  sum11_t [COMP-1:0][BASE_N-1:0] inner_diff_r;
  sum11_t [COMP-1:0][BASE_N-1:0] side_sum_r;
  sum12_t [COMP-1:0][BASE_N-1:0] edge_sum_r;
  sum12_t [COMP-1:0][BASE_N-1:0] near_diff_r;
  real_t  [COMP-1:0][BASE_N-1:0] x0_r;
  coef_t  [COMP-1:0][BASE_N-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMP; c++) begin
      for (int j = 0; j < BASE_N; j++) begin
        outer_diff_r[c][j] <= (SMP_W + 1)'(win[c][j+3]) - (SMP_W + 1)'(win[c][j]);
        inner_diff_r[c][j] <= (SMP_W + 1)'(win[c][j+1]) - (SMP_W + 1)'(win[c][j+2]);
        side_sum_r[c][j]   <= (SMP_W + 1)'(win[c][j]) + (SMP_W + 1)'(win[c][j+2]);
        edge_sum_r[c][j]   <= 2 * E_W'(win[c][j]) + E_W'(win[c][j+3]);
        near_diff_r[c][j]  <= 2 * E_W'(win[c][j+2]) - E_W'(win[c][j+1]);
        x0_r[c][j]         <= win[c][j+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMP; c++) begin
      for (int j = 0; j < BASE_N; j++) begin
        coef_r[c][j].x0 <= x0_r[c][j];
        coef_r[c][j].a3 <= A3_W'(outer_diff_r[c][j]) + 3 * A3_W'(inner_diff_r[c][j]);
        coef_r[c][j].a2 <= A2_W'(side_sum_r[c][j]) - 2 * A2_W'(x0_r[c][j]);
        coef_r[c][j].a1 <= 3 * A1_W'(near_diff_r[c][j]) - A1_W'(edge_sum_r[c][j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // 3:1 basepoint mux per output sample
  // ---------------------------------------------------------------------------
  coef_t [ COMP-1:0][OUT_N-1:0] sel_r;
  logic  [OUT_N-1:0][ MU_W-1:0] mu_r;
  logic  [OUT_N-1:0][MU6_W-1:0] mu6_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      for (int c = 0; c < COMP; c++) begin
        case (i_base[m])
          2'b11:   sel_r[c][m] <= coef_r[c][m];
          2'b01:   sel_r[c][m] <= coef_r[c][(m+2<BASE_N)?m+2 : BASE_N-1];
          default: sel_r[c][m] <= coef_r[c][(m+1<BASE_N)?m+1 : BASE_N-1];
        endcase
      end
      mu_r[m]  <= i_mu[m];
      mu6_r[m] <= MU6_W'((32'(i_mu[m]) * 32'd5461 + 32'd2048) >> 12);
    end
  end

  // ---------------------------------------------------------------------------
  // Horner steps, 6y = 6x0 + mu (a1 + mu (3 a2 + mu a3))
  // ---------------------------------------------------------------------------
  p3_t   [COMP-1:0][OUT_N-1:0]            p3_r;
  u_t    [COMP-1:0][OUT_N-1:0]            u_r;
  p2_t   [COMP-1:0][OUT_N-1:0]            p2_r;
  v_t    [COMP-1:0][OUT_N-1:0]            v_r;
  p1_t   [COMP-1:0][OUT_N-1:0]            p1_r;
  a2_t   [COMP-1:0][OUT_N-1:0]            a2_r;
  a1_t   [COMP-1:0][      2:0][OUT_N-1:0] a1_pipe_r;
  real_t [COMP-1:0][      4:0][OUT_N-1:0] x0_pipe_r;
  logic  [     3:0][OUT_N-1:0][ MU_W-1:0] mu_pipe_r;
  logic  [     3:0][OUT_N-1:0][MU6_W-1:0] mu6_pipe_r;
  real_t [COMP-1:0][OUT_N-1:0]            y_r;

  always_ff @(posedge i_clk) begin
    mu_pipe_r[0]  <= mu_r;
    mu6_pipe_r[0] <= mu6_r;
    for (int s = 1; s < 4; s++) begin
      mu_pipe_r[s]  <= mu_pipe_r[s-1];
      mu6_pipe_r[s] <= mu6_pipe_r[s-1];
    end
    for (int c = 0; c < COMP; c++) begin
      for (int m = 0; m < OUT_N; m++) begin
        a2_r[c][m]         <= sel_r[c][m].a2;
        a1_pipe_r[c][0][m] <= sel_r[c][m].a1;
        x0_pipe_r[c][0][m] <= sel_r[c][m].x0;
      end
      for (int s = 1; s < 3; s++) a1_pipe_r[c][s] <= a1_pipe_r[c][s-1];
      for (int s = 1; s < 5; s++) x0_pipe_r[c][s] <= x0_pipe_r[c][s-1];
    end
  end

  function automatic real_t saturate(logic signed [Y_W-1:0] value);
    if (value > Y_W'((1 << (SMP_W - 1)) - 1)) return real_t'((1 << (SMP_W - 1)) - 1);
    if (value < -Y_W'(1 << (SMP_W - 1))) return real_t'(-(1 << (SMP_W - 1)));
    return real_t'(value);
  endfunction

  // x0 and the rounding half share one word, so the last step is one add
  localparam int DROP = GUARD + MU6_FRAC;

  /* verilator lint_off UNUSEDSIGNAL */  // bits below the output LSB
  p1_t [COMP-1:0][OUT_N-1:0] y_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < COMP; c++) begin
      for (int m = 0; m < OUT_N; m++) begin
        y_full[c][m] = p1_r[c][m] + ((P1_W'(x0_pipe_r[c][4][m]) <<< DROP) | (P1_W'(1) << (DROP - 1)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMP; c++) begin
      for (int m = 0; m < OUT_N; m++) begin
        p3_r[c][m] <= P3_W'(sel_r[c][m].a3) * P3_W'({1'b0, mu_r[m]});
        u_r[c][m] <= ((U_W'(3) * U_W'(a2_r[c][m])) <<< GUARD) + U_W'(p3_r[c][m] >>> (MU_W - GUARD));
        p2_r[c][m] <= P2_W'(u_r[c][m]) * P2_W'({1'b0, mu_pipe_r[1][m]});
        v_r[c][m] <= (V_W'(a1_pipe_r[c][2][m]) <<< GUARD) + V_W'(p2_r[c][m] >>> MU_W);
        p1_r[c][m] <= P1_W'(v_r[c][m]) * P1_W'({1'b0, mu6_pipe_r[3][m]});
        y_r[c][m] <= saturate(Y_W'(y_full[c][m] >>> DROP));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      o_x[m].re = y_r[0][m];
      o_x[m].im = y_r[1][m];
      o_y[m].re = y_r[2][m];
      o_y[m].im = y_r[3][m];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // i_valid marks the cycle of i_base and i_mu, LEAD cycles after the window.
  // At mu = 0 the polynomial passes through its basepoint, so the output is
  // the window sample at the basepoint, exactly.
  localparam logic [1:0] BASE_ILLEGAL = 2'b10;

  function automatic int mu6_error(logic [MU_W-1:0] mu, logic [MU6_W-1:0] mu6);
    return 3 * int'(mu6) - 4 * int'(mu);
  endfunction

  // Lanes near the top of the beat have no coefficient set for a later
  // basepoint, so the exactness checks cover only the sets that exist.
  for (genvar m = 0; m < OUT_N; m++) begin : g_check
    a_base_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_base[m] != BASE_ILLEGAL);
    a_mu6_scale :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_valid
    ) |-> (mu6_error(
        mu_r[m], mu6_r[m]
    ) <= 2 && mu6_error(
        mu_r[m], mu6_r[m]
    ) >= -2));
    a_exact_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_mu[m] == '0 && i_base[m] == 2'b11) |-> ##LATENCY
      (o_x[m] == $past(
        i_win_x[m+1], LATENCY + LEAD
    ) && o_y[m] == $past(
        i_win_y[m+1], LATENCY + LEAD
    )));
    if (m + 1 < BASE_N) begin : g_on
      a_exact_on :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_mu[m] == '0 && i_base[m] == 2'b00) |-> ##LATENCY
        (o_x[m] == $past(
          i_win_x[m+2], LATENCY + LEAD
      ) && o_y[m] == $past(
          i_win_y[m+2], LATENCY + LEAD
      )));
    end
    if (m + 2 < BASE_N) begin : g_early
      a_exact_early :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_mu[m] == '0 && i_base[m] == 2'b01) |-> ##LATENCY
        (o_x[m] == $past(
          i_win_x[m+3], LATENCY + LEAD
      ) && o_y[m] == $past(
          i_win_y[m+3], LATENCY + LEAD
      )));
    end
  end

endmodule
