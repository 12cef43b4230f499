// =============================================================================
// gsv_tr_farrow_component.sv : Farrow interpolation of one real component
// =============================================================================

module gsv_tr_farrow_component
  import gsv_pkg::*;
#(
    parameter int P = 16,
    parameter int MU_W = 10
) (
    input  logic                             i_clk,
    input  logic        [2*P+3:0][SMP_W-1:0] i_win,
    input  logic        [  2*P:0][      1:0] i_base,
    input  logic        [  2*P:0][ MU_W-1:0] i_mu_cubic,
    input  logic        [  2*P:0][ MU_W-1:0] i_mu_square,
    input  logic        [  2*P:0][   MU_W:0] i_mu6_linear,
    output logic signed [  2*P:0][SMP_W-1:0] o_y
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OUT_N = 2 * P + 1;
  localparam int WIN_N = 2 * P + 4;
  localparam int BASE_N = 2 * P + 1;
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
  localparam int E_W = SMP_W + 2;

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

  real_t [WIN_N-1:0] win;

  assign win = i_win;

  // ---------------------------------------------------------------------------
  // Coefficients per basepoint, two stages
  // ---------------------------------------------------------------------------
  // Base j holds basepoint j - 1, whose taps are window entries j to j + 3.
  sum11_t [BASE_N-1:0] outer_diff_r;
  sum11_t [BASE_N-1:0] inner_diff_r;
  sum11_t [BASE_N-1:0] side_sum_r;
  sum12_t [BASE_N-1:0] edge_sum_r;
  sum12_t [BASE_N-1:0] near_diff_r;
  real_t  [BASE_N-1:0] x0_r;
  coef_t  [BASE_N-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < BASE_N; j++) begin
      outer_diff_r[j] <= (SMP_W + 1)'(win[j+3]) - (SMP_W + 1)'(win[j]);
      inner_diff_r[j] <= (SMP_W + 1)'(win[j+1]) - (SMP_W + 1)'(win[j+2]);
      side_sum_r[j]   <= (SMP_W + 1)'(win[j]) + (SMP_W + 1)'(win[j+2]);
      edge_sum_r[j]   <= 2 * E_W'(win[j]) + E_W'(win[j+3]);
      near_diff_r[j]  <= 2 * E_W'(win[j+2]) - E_W'(win[j+1]);
      x0_r[j]         <= win[j+1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < BASE_N; j++) begin
      coef_r[j].x0 <= x0_r[j];
      coef_r[j].a3 <= A3_W'(outer_diff_r[j]) + 3 * A3_W'(inner_diff_r[j]);
      coef_r[j].a2 <= A2_W'(side_sum_r[j]) - 2 * A2_W'(x0_r[j]);
      coef_r[j].a1 <= 3 * A1_W'(near_diff_r[j]) - A1_W'(edge_sum_r[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // 3:1 basepoint mux per output sample
  // ---------------------------------------------------------------------------
  coef_t [OUT_N-1:0] sel_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      case (i_base[m])
        2'b11:   sel_r[m] <= coef_r[m];
        2'b01:   sel_r[m] <= coef_r[(m+2<BASE_N)?m+2 : BASE_N-1];
        default: sel_r[m] <= coef_r[(m+1<BASE_N)?m+1 : BASE_N-1];
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Horner steps, 6y = 6x0 + mu (a1 + mu (3 a2 + mu a3))
  // ---------------------------------------------------------------------------
  p3_t   [OUT_N-1:0]            p3_r;
  u_t    [OUT_N-1:0]            u_r;
  p2_t   [OUT_N-1:0]            p2_r;
  v_t    [OUT_N-1:0]            v_r;
  p1_t   [OUT_N-1:0]            p1_r;
  a2_t   [OUT_N-1:0]            a2_r;
  a1_t   [      2:0][OUT_N-1:0] a1_pipe_r;
  real_t [      4:0][OUT_N-1:0] x0_pipe_r;
  real_t [OUT_N-1:0]            y_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      a2_r[m]         <= sel_r[m].a2;
      a1_pipe_r[0][m] <= sel_r[m].a1;
      x0_pipe_r[0][m] <= sel_r[m].x0;
    end
    for (int s = 1; s < 3; s++) a1_pipe_r[s] <= a1_pipe_r[s-1];
    for (int s = 1; s < 5; s++) x0_pipe_r[s] <= x0_pipe_r[s-1];
  end

  function automatic real_t saturate(logic signed [Y_W-1:0] value);
    if (value > Y_W'((1 << (SMP_W - 1)) - 1)) return real_t'((1 << (SMP_W - 1)) - 1);
    if (value < -Y_W'(1 << (SMP_W - 1))) return real_t'(-(1 << (SMP_W - 1)));
    return real_t'(value);
  endfunction

  // x0 and the rounding half share one word, so the last step is one add
  localparam int DROP = GUARD + MU6_FRAC;

  /* verilator lint_off UNUSEDSIGNAL */  // bits below the output LSB
  p1_t [OUT_N-1:0] y_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      y_full[m] = p1_r[m] + ((P1_W'(x0_pipe_r[4][m]) <<< DROP) | (P1_W'(1) << (DROP - 1)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      p3_r[m] <= P3_W'(sel_r[m].a3) * P3_W'({1'b0, i_mu_cubic[m]});
      u_r[m]  <= ((U_W'(3) * U_W'(a2_r[m])) <<< GUARD) + U_W'(p3_r[m] >>> (MU_W - GUARD));
      p2_r[m] <= P2_W'(u_r[m]) * P2_W'({1'b0, i_mu_square[m]});
      v_r[m]  <= (V_W'(a1_pipe_r[2][m]) <<< GUARD) + V_W'(p2_r[m] >>> MU_W);
      p1_r[m] <= P1_W'(v_r[m]) * P1_W'({1'b0, i_mu6_linear[m]});
      y_r[m]  <= saturate(Y_W'(y_full[m] >>> DROP));
    end
  end

  assign o_y = y_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A zero last product leaves the basepoint sample, exactly.
  for (genvar m = 0; m < OUT_N; m++) begin : g_check
    a_zero_product_exact :
    assert property (@(posedge i_clk) p1_r[m] == '0 && !$isunknown(
        x0_pipe_r[4][m]
    ) |=> y_r[m] == $past(
        x0_pipe_r[4][m]
    ));
  end

endmodule
