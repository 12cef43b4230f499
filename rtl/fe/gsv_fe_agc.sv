// =============================================================================
// gsv_fe_agc.sv : polarization automatic gain control
// =============================================================================

module gsv_fe_agc
  import gsv_pkg::*;
  import gsv_fe_stage_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [    2*P-1:0][ S1_W-1:0] i_i,
    input  logic [    2*P-1:0][ S1_W-1:0] i_q,
    input  logic                          i_upd,
    input  logic                          i_en,
    input  logic [        3:0]            i_shift,
    input  logic [POWER_W-1:0]            i_target,
    output logic [    2*P-1:0][OUT_W-1:0] o_i,
    output logic [    2*P-1:0][OUT_W-1:0] o_q,
    output logic [       15:0]            o_gain
);

  localparam int N = 2 * P;
  localparam int LT = $clog2(N);
  localparam int GAIN_W = 16;
  localparam int ACC_W = 32;
  localparam int PROD_W = GAIN_W + S1_W + 1;
  localparam int SQ_W = 2 * OUT_W;
  localparam int SUM_W = SQ_W + LT + 1;
  localparam int ERR_W = SUM_W + 2;
  localparam logic signed [ACC_W-1:0] A_MAX = (ACC_W'(1) <<< 28) - 1;
  localparam logic signed [ACC_W-1:0] A_RESET = ACC_W'(1) <<< 24;

  // Each copy of the gain drives the products of FANOUT lanes
  localparam int FANOUT = 16;
  localparam int COPIES = (N + FANOUT - 1) / FANOUT;

  function automatic logic [OUT_W-1:0] sat(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(511)) return OUT_W'(511);
    if (value < -ACC_W'(512)) return -OUT_W'(512);
    return OUT_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Gain
  // ---------------------------------------------------------------------------
  logic signed [ACC_W-1:0] a_r;
  logic signed [ACC_W-1:0] a_nxt;
  logic [COPIES-1:0][GAIN_W-1:0] gain_r;
  logic signed [PROD_W-1:0] prod_i_r[N];
  logic signed [PROD_W-1:0] prod_q_r[N];
  logic signed [OUT_W-1:0] y_i_r[N];
  logic signed [OUT_W-1:0] y_q_r[N];
  logic signed [S1_W-1:0] i_in[N];
  logic signed [S1_W-1:0] q_in[N];

  always_comb begin
    for (int n = 0; n < N; n++) begin
      i_in[n] = i_i[n];
      q_in[n] = i_q[n];
    end
  end

  // The copies load the next state of A, so they always equal the gain of A
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gain_r <= {COPIES{GAIN_W'(A_RESET >>> 12)}};
    else gain_r <= {COPIES{GAIN_W'(a_nxt >>> 12)}};
  end

  assign o_gain = GAIN_W'(a_r >>> 12);

  // Operands are cast to the product width, because one simulator dropped the
  // sign extension of mixed-width signed products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      prod_i_r[n] <= PROD_W'($signed({1'b0, gain_r[n/FANOUT]})) * PROD_W'(i_in[n]);
      prod_q_r[n] <= PROD_W'($signed({1'b0, gain_r[n/FANOUT]})) * PROD_W'(q_in[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      y_i_r[n] <= sat((ACC_W'(prod_i_r[n]) + ACC_W'(1 << 11)) >>> 12);
      y_q_r[n] <= sat((ACC_W'(prod_q_r[n]) + ACC_W'(1 << 11)) >>> 12);
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      o_i[n] = y_i_r[n];
      o_q[n] = y_q_r[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Output power of the beat
  // ---------------------------------------------------------------------------
  logic [2*N-1:0][SQ_W-1:0] square_r;
  logic [SUM_W-1:0] power_sum;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      square_r[2*n]   <= SQ_W'(y_i_r[n]) * SQ_W'(y_i_r[n]);
      square_r[2*n+1] <= SQ_W'(y_q_r[n]) * SQ_W'(y_q_r[n]);
    end
  end

  gsv_adder_tree #(
      .N    (2 * N),
      .IN_W (SQ_W),
      .OUT_W(SUM_W)
  ) u_power (
      .i_clk(i_clk),
      .i_in (square_r),
      .o_sum(power_sum)
  );

  // ---------------------------------------------------------------------------
  // Step, then the clipped accumulator
  // ---------------------------------------------------------------------------
  logic signed [ERR_W-1:0] err;
  logic signed [ERR_W-1:0] step_r;
  logic upd_r;
  logic en_r;

  assign err = $signed(
      {{(ERR_W - POWER_W - 2) {1'b0}}, i_target, 2'b00}
  ) - ERR_W'($signed(
      power_sum
  ) >>> LT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      upd_r  <= 1'b0;
      en_r   <= 1'b0;
    end else begin
      step_r <= err >>> i_shift;
      upd_r  <= i_upd;
      en_r   <= i_en;
    end
  end

  always_comb begin
    logic signed [ACC_W-1:0] a_sum;
    a_sum = a_r + ACC_W'(step_r);
    a_nxt = a_r;
    if (!en_r) a_nxt = A_RESET;
    else if (upd_r) a_nxt = (a_sum > A_MAX) ? A_MAX : (a_sum < 0) ? '0 : a_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_r <= A_RESET;
    else a_r <= a_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_r >= 0 && a_r <= A_MAX);
  for (genvar k = 0; k < COPIES; k++) begin : g_copy_check
    a_gain_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_r[k] == GAIN_W'(a_r >>> 12));
  end

endmodule
