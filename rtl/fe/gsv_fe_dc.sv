// =============================================================================
// gsv_fe_dc.sv : lane running-mean DC removal
// =============================================================================

module gsv_fe_dc
  import gsv_fe_stage_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [2*P-1:0][S1_W-1:0] i_s1,
    input  logic                     i_upd,
    input  logic                     i_en,
    input  logic [    3:0]           i_shift,
    output logic [2*P-1:0][S1_W-1:0] o_s2
);

  localparam int N = 2 * P;
  localparam int LT = $clog2(N);
  localparam int SUM_W = S1_W + LT;
  localparam int MEAN_W = 28;
  localparam int FRAC = 16;
  localparam int STEP_W = SUM_W + FRAC - LT;

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] sum;

  gsv_adder_tree #(
      .N    (N),
      .IN_W (S1_W),
      .OUT_W(SUM_W)
  ) u_sum (
      .i_clk(i_clk),
      .i_in (i_s1),
      .o_sum(sum)
  );

  // ---------------------------------------------------------------------------
  // Mean update, M - M/2^k + S/2^k
  // ---------------------------------------------------------------------------
  logic signed [STEP_W-1:0] step_r;
  logic [3:0] shift_r;
  logic upd_r;
  logic en_r;
  logic signed [MEAN_W-1:0] mean_r;
  logic signed [MEAN_W-FRAC-1:0] mean_round_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= '0;
      shift_r <= '0;
      upd_r   <= 1'b0;
      en_r    <= 1'b0;
    end else begin
      step_r  <= $signed({sum, {(FRAC - LT) {1'b0}}}) >>> i_shift;
      shift_r <= i_shift;
      upd_r   <= i_upd;
      en_r    <= i_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !en_r) mean_r <= '0;
    else if (upd_r) mean_r <= mean_r - (mean_r >>> shift_r) + MEAN_W'(step_r);
  end

  always_ff @(posedge i_clk) begin
    /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point
    logic signed [MEAN_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = mean_r + MEAN_W'(1 << (FRAC - 1));
    if (!i_rst_n) mean_round_r <= '0;
    else mean_round_r <= rounded[MEAN_W-1:FRAC];
  end

  // ---------------------------------------------------------------------------
  // Subtract
  // ---------------------------------------------------------------------------
  logic [N-1:0][S1_W-1:0] s2_r;
  logic signed [S1_W-1:0] s1[N];

  always_comb begin
    for (int i = 0; i < N; i++) s1[i] = i_s1[i];
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      logic signed [S1_W+1:0] diff;
      diff = (S1_W + 2)'(s1[i]) - (S1_W + 2)'(mean_round_r);
      if (diff > (S1_W + 2)'(1023)) s2_r[i] <= S1_W'(1023);
      else if (diff < -(S1_W + 2)'(1024)) s2_r[i] <= -S1_W'(1024);
      else s2_r[i] <= S1_W'(diff);
    end
  end

  assign o_s2 = s2_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_mean_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mean_r <= $signed(
      MEAN_W'(1 << 26)
  )) && (mean_r >= -$signed(
      MEAN_W'(1 << 26)
  )));

endmodule
