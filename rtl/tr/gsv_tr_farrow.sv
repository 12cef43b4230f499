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
  /* verilator lint_off UNUSEDPARAM */  // read by the caller
  localparam int LEAD = 2;
  localparam int LATENCY = 7;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic signed [SMP_W-1:0] real_t;

  // ---------------------------------------------------------------------------
  // Real components, X re, X im, Y re, Y im
  // ---------------------------------------------------------------------------
  real_t [COMP-1:0][WIN_N-1:0] win;
  real_t [COMP-1:0][OUT_N-1:0] y;

  always_comb begin
    for (int i = 0; i < WIN_N; i++) begin
      win[0][i] = i_win_x[i].re;
      win[1][i] = i_win_x[i].im;
      win[2][i] = i_win_y[i].re;
      win[3][i] = i_win_y[i].im;
    end
  end

  // ---------------------------------------------------------------------------
  // Fractional delay, shared by the four components
  // ---------------------------------------------------------------------------
  logic [OUT_N-1:0][MU_W-1:0] mu_cubic;
  logic [OUT_N-1:0][MU_W-1:0] mu_square;
  logic [OUT_N-1:0][  MU_W:0] mu6_linear;

  gsv_tr_farrow_mu #(
      .P   (P),
      .MU_W(MU_W)
  ) u_mu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_mu        (i_mu),
      .o_mu_cubic  (mu_cubic),
      .o_mu_square (mu_square),
      .o_mu6_linear(mu6_linear)
  );

  // ---------------------------------------------------------------------------
  // Interpolation per component
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < COMP; c++) begin : g_component
    gsv_tr_farrow_component #(
        .P   (P),
        .MU_W(MU_W)
    ) u_component (
        .i_clk       (i_clk),
        .i_win       (win[c]),
        .i_base      (i_base),
        .i_mu_cubic  (mu_cubic),
        .i_mu_square (mu_square),
        .i_mu6_linear(mu6_linear),
        .o_y         (y[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      o_x[m].re = y[0][m];
      o_x[m].im = y[1][m];
      o_y[m].re = y[2][m];
      o_y[m].im = y[3][m];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // i_valid marks the cycle of i_base and i_mu, LEAD cycles after the window.
  // At mu = 0 the polynomial passes through its basepoint, so the output is
  // the window sample at the basepoint, exactly.
  localparam logic [1:0] BASE_ILLEGAL = 2'b10;

  // Lanes near the top of the beat have no coefficient set for a later
  // basepoint, so the exactness checks cover only the sets that exist.
  for (genvar m = 0; m < OUT_N; m++) begin : g_check
    a_base_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_base[m] != BASE_ILLEGAL);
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
