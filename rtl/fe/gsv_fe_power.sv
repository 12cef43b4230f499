// =============================================================================
// gsv_fe_power.sv : pre-AGC block power of one polarization
// =============================================================================

module gsv_fe_power
  import gsv_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [    2*P-1:0][ADC_W-1:0] i_xi,
    input  logic [    2*P-1:0][ADC_W-1:0] i_xq,
    input  logic                          i_blk_start,
    output logic [POWER_W-1:0]            o_power,
    output logic                          o_valid
);

  localparam int N = 2 * P;
  localparam int LT = $clog2(N);
  localparam int SQ_W = 2 * ADC_W;
  localparam int SUM_W = SQ_W + LT + 1;
  localparam int ACC_W = 32;
  localparam int BLOCK_SHIFT = 11;

  // ---------------------------------------------------------------------------
  // Beat sum of squares
  // ---------------------------------------------------------------------------
  logic [2*N-1:0][SQ_W-1:0] square_r;
  logic [SUM_W-1:0] beat_sum;

  logic signed [ADC_W-1:0] xi[N];
  logic signed [ADC_W-1:0] xq[N];

  always_comb begin
    for (int n = 0; n < N; n++) begin
      xi[n] = i_xi[n];
      xq[n] = i_xq[n];
    end
  end

  // Operands are cast to the product width, because one simulator dropped the
  // sign extension of mixed-width signed products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      square_r[2*n]   <= SQ_W'(xi[n]) * SQ_W'(xi[n]);
      square_r[2*n+1] <= SQ_W'(xq[n]) * SQ_W'(xq[n]);
    end
  end

  gsv_adder_tree #(
      .N    (2 * N),
      .IN_W (SQ_W),
      .OUT_W(SUM_W)
  ) u_sum (
      .i_clk(i_clk),
      .i_in (square_r),
      .o_sum(beat_sum)
  );

  // ---------------------------------------------------------------------------
  // Block accumulation, saturating
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] acc_r;
  logic seen_r;
  logic [POWER_W-1:0] power_r;
  logic valid_r;
  logic [ACC_W:0] acc_sum;
  logic [ACC_W-BLOCK_SHIFT-1:0] mean;

  assign acc_sum = {1'b0, acc_r} + (ACC_W + 1)'(beat_sum);
  assign mean = acc_r[ACC_W-1:BLOCK_SHIFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      seen_r  <= 1'b0;
      power_r <= '0;
      valid_r <= 1'b0;
    end else begin
      valid_r <= 1'b0;
      if (i_blk_start) begin
        acc_r  <= ACC_W'(beat_sum);
        seen_r <= 1'b1;
        if (seen_r) begin
          power_r <= (mean > (ACC_W - BLOCK_SHIFT)'({POWER_W{1'b1}})) ? '1 : POWER_W'(mean);
          valid_r <= 1'b1;
        end
      end else begin
        acc_r <= acc_sum[ACC_W] ? '1 : acc_sum[ACC_W-1:0];
      end
    end
  end

  assign o_power = power_r;
  assign o_valid = valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

endmodule
