// =============================================================================
// gsv_fe_gsop.sv : adaptive Gram-Schmidt orthogonalization
// =============================================================================

module gsv_fe_gsop
  import gsv_fe_stage_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [2*P-1:0][S1_W-1:0] i_i,
    input  logic [2*P-1:0][S1_W-1:0] i_q,
    input  logic                     i_upd,
    input  logic                     i_en,
    input  logic [    3:0]           i_shift,
    output logic [2*P-1:0][S1_W-1:0] o_i,
    output logic [2*P-1:0][S1_W-1:0] o_q
);

  localparam int N = 2 * P;
  localparam int LT = $clog2(N);
  localparam int COEF_W = 16;
  localparam int ACC_W = 32;
  localparam int PROD_W = 2 * S1_W;
  localparam int SUM_W = PROD_W + LT;
  localparam int DIFF_W = SUM_W + 1;
  localparam logic signed [ACC_W-1:0] R_MIN = -(ACC_W'(1) <<< 25);
  localparam logic signed [ACC_W-1:0] R_MAX = (ACC_W'(1) <<< 25) - 1;
  localparam logic signed [ACC_W-1:0] G_MAX = (ACC_W'(1) <<< 26) - 1;
  localparam logic signed [ACC_W-1:0] G_RESET = ACC_W'(1) <<< 24;

  // Each copy of a coefficient drives the products of FANOUT lanes
  localparam int FANOUT = 16;
  localparam int COPIES = (N + FANOUT - 1) / FANOUT;

  function automatic logic [S1_W-1:0] sat(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(1023)) return S1_W'(1023);
    if (value < -ACC_W'(1024)) return -S1_W'(1024);
    return S1_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  logic signed [ACC_W-1:0] r_r;
  logic signed [ACC_W-1:0] g_r;
  logic signed [ACC_W-1:0] r_nxt;
  logic signed [ACC_W-1:0] g_nxt;
  logic [COPIES-1:0][COEF_W-1:0] rho_r;
  logic [COEF_W-1:0] g_d1_r;
  logic [COPIES-1:0][COEF_W-1:0] g_d2_r;

  // The rho copies load the next state of R, so they always equal rho of R.
  // The gain is delayed two cycles so that both coefficients of a beat come
  // from the same update.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rho_r  <= '0;
      g_d1_r <= COEF_W'(1 << 14);
      g_d2_r <= {COPIES{COEF_W'(1 << 14)}};
    end else begin
      rho_r  <= {COPIES{COEF_W'(r_nxt >>> 10)}};
      g_d1_r <= COEF_W'(g_r >>> 10);
      g_d2_r <= {COPIES{g_d1_r}};
    end
  end

  // ---------------------------------------------------------------------------
  // Q - rho I, then g (Q - rho I)
  // ---------------------------------------------------------------------------
  logic signed [S1_W-1:0] i_in[N];
  logic signed [S1_W-1:0] q_in[N];
  logic signed [COEF_W+S1_W-1:0] rho_prod_r[N];
  logic signed [S1_W-1:0] i6_r[N];
  logic signed [S1_W-1:0] q6_r[N];
  logic signed [S1_W-1:0] i7_r[N];
  logic signed [S1_W-1:0] t_r[N];
  logic signed [COEF_W+S1_W:0] g_prod_r[N];
  logic signed [S1_W-1:0] i8_r[N];
  logic signed [S1_W-1:0] i9_r[N];
  logic signed [S1_W-1:0] q9_r[N];

  always_comb begin
    for (int n = 0; n < N; n++) begin
      i_in[n] = i_i[n];
      q_in[n] = i_q[n];
    end
  end

  // Operands are cast to the product width, because one simulator dropped the
  // sign extension of mixed-width signed products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      rho_prod_r[n] <= (COEF_W + S1_W)'($signed(rho_r[n/FANOUT])) * (COEF_W + S1_W)'(i_in[n]);
      i6_r[n] <= i_in[n];
      q6_r[n] <= q_in[n];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      logic signed [ACC_W-1:0] diff;
      diff = $signed({{(ACC_W - S1_W - 14) {q6_r[n][S1_W-1]}}, q6_r[n], 14'h2000}) -
          ACC_W'(rho_prod_r[n]);
      t_r[n]  <= sat(diff >>> 14);
      i7_r[n] <= i6_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      g_prod_r[n] <= (COEF_W + S1_W + 1)'($signed(
          {1'b0, g_d2_r[n/FANOUT]}
      )) * (COEF_W + S1_W + 1)'(t_r[n]);
      i8_r[n] <= i7_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      q9_r[n] <= sat((ACC_W'(g_prod_r[n]) + ACC_W'(1 << 13)) >>> 14);
      i9_r[n] <= i8_r[n];
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      o_i[n] = i9_r[n];
      o_q[n] = q9_r[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sums of I Q', I^2 and Q'^2
  // ---------------------------------------------------------------------------
  logic [N-1:0][PROD_W-1:0] iq_r;
  logic [N-1:0][PROD_W-1:0] ii_r;
  logic [N-1:0][PROD_W-1:0] qq_r;
  logic [SUM_W-1:0] iq_sum;
  logic [SUM_W-1:0] ii_sum;
  logic [SUM_W-1:0] qq_sum;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      iq_r[n] <= PROD_W'(i9_r[n]) * PROD_W'(q9_r[n]);
      ii_r[n] <= PROD_W'(i9_r[n]) * PROD_W'(i9_r[n]);
      qq_r[n] <= PROD_W'(q9_r[n]) * PROD_W'(q9_r[n]);
    end
  end

  gsv_adder_tree #(
      .N    (N),
      .IN_W (PROD_W),
      .OUT_W(SUM_W)
  ) u_iq (
      .i_clk(i_clk),
      .i_in (iq_r),
      .o_sum(iq_sum)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (PROD_W),
      .OUT_W(SUM_W)
  ) u_ii (
      .i_clk(i_clk),
      .i_in (ii_r),
      .o_sum(ii_sum)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (PROD_W),
      .OUT_W(SUM_W)
  ) u_qq (
      .i_clk(i_clk),
      .i_in (qq_r),
      .o_sum(qq_sum)
  );

  // ---------------------------------------------------------------------------
  // Steps, then the clipped accumulators
  // ---------------------------------------------------------------------------
  logic signed [DIFF_W-1:0] d_full;
  logic signed [DIFF_W-1:0] rho_step_r;
  logic signed [DIFF_W-1:0] gain_step_r;
  logic upd_r;
  logic en_r;
  logic [4:0] e_shift;

  assign e_shift = 5'(i_shift) + 5'(LT - 3);
  assign d_full  = DIFF_W'($signed(ii_sum)) - DIFF_W'($signed(qq_sum));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rho_step_r  <= '0;
      gain_step_r <= '0;
      upd_r       <= 1'b0;
      en_r        <= 1'b0;
    end else begin
      rho_step_r  <= DIFF_W'($signed(iq_sum)) >>> e_shift;
      gain_step_r <= d_full >>> e_shift;
      upd_r       <= i_upd;
      en_r        <= i_en;
    end
  end

  always_comb begin
    logic signed [ACC_W-1:0] r_sum;
    logic signed [ACC_W-1:0] g_sum;
    r_sum = r_r + ACC_W'(rho_step_r);
    g_sum = g_r + ACC_W'(gain_step_r);
    r_nxt = r_r;
    g_nxt = g_r;
    if (!en_r) begin
      r_nxt = '0;
      g_nxt = G_RESET;
    end else if (upd_r) begin
      r_nxt = (r_sum > R_MAX) ? R_MAX : (r_sum < R_MIN) ? R_MIN : r_sum;
      g_nxt = (g_sum > G_MAX) ? G_MAX : (g_sum < 0) ? '0 : g_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_r <= '0;
      g_r <= G_RESET;
    end else begin
      r_r <= r_nxt;
      g_r <= g_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_rho_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_r >= R_MIN && r_r <= R_MAX);
  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) g_r >= 0 && g_r <= G_MAX);
  for (genvar k = 0; k < COPIES; k++) begin : g_copy_check
    a_rho_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rho_r[k] == COEF_W'(r_r >>> 10));
    a_gain_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> g_d2_r[k] == $past(
        g_d1_r
    ));
  end

endmodule
