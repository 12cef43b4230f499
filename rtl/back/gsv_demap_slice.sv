// =============================================================================
// gsv_demap_slice.sv : max-log LLRs of one symbol
// =============================================================================

module gsv_demap_slice
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int RADIUS2_W = 2 * RADIUS_W,
    parameter int RH_W      = 14
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  sym_t                 i_sym,
    input  logic [ RADIUS_W-1:0] i_radius_out,
    input  logic [RADIUS2_W-1:0] i_radius_out_sq_s1,
    input  logic [     RH_W-1:0] i_radius_half_s1,
    input  logic [RADIUS2_W-1:0] i_radius_in_sq_s2,
    input  logic                 i_qpsk_s2,
    input  logic [INV_VAR_W-1:0] i_inv_var_s6,
    input  logic [          2:0] i_shift_s8,
    input  logic                 i_qpsk_s9,
    input  logic                 i_keep_s9,
    output logic [  3*LLR_W-1:0] o_llr
);

  localparam int PROD_XY_W = RADIUS_W + SYM_W;
  localparam int SUM_W = SYM_W + 1;
  localparam int PROD_UV_W = RH_W + SUM_W + 1;
  localparam int METRIC_W = 30;
  localparam int SPLIT = 14;
  localparam int HIGH_W = METRIC_W - SPLIT;
  localparam int PART_HI_W = HIGH_W + INV_VAR_W + 1;
  localparam int PART_LO_W = SPLIT + INV_VAR_W;
  localparam int PROD_W = PART_HI_W + SPLIT + 1;
  localparam int T_W = PROD_W - 21;

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [T_W-1:0] scaled_t;
  typedef logic signed [LLR_W-1:0] llr_t;

  localparam metric_t METRIC_MAX = {1'b0, {(METRIC_W - 1) {1'b1}}};
  localparam llr_t LLR_MAX = llr_t'(2 ** (LLR_W - 1) - 1);
  localparam scaled_t SCALED_MAX = scaled_t'(LLR_MAX);
  localparam scaled_t SCALED_ONE = scaled_t'(1);

  // ---------------------------------------------------------------------------
  // Stage 1, outer-ring projections
  // ---------------------------------------------------------------------------
  logic signed [PROD_XY_W-1:0] px_r;
  logic signed [PROD_XY_W-1:0] py_r;
  logic signed [    SUM_W-1:0] u_r;
  logic signed [    SUM_W-1:0] v_r;

  always_ff @(posedge i_clk) begin
    px_r <= PROD_XY_W'($signed({1'b0, i_radius_out}) * i_sym.re);
    py_r <= PROD_XY_W'($signed({1'b0, i_radius_out}) * i_sym.im);
    u_r  <= SUM_W'(i_sym.im) + SUM_W'(i_sym.re);
    v_r  <= SUM_W'(i_sym.im) - SUM_W'(i_sym.re);
  end

  // ---------------------------------------------------------------------------
  // Stage 2, inner-ring projections and outer metrics
  // ---------------------------------------------------------------------------
  logic signed [PROD_UV_W-1:0] pu_r;
  logic signed [PROD_UV_W-1:0] pv_r;
  metric_t                     outer_base;
  metric_t     [          3:0] outer_r;

  assign outer_base = metric_t'({i_radius_out_sq_s1, 2'b00});

  always_ff @(posedge i_clk) begin
    pu_r       <= PROD_UV_W'($signed({1'b0, i_radius_half_s1}) * u_r);
    pv_r       <= PROD_UV_W'($signed({1'b0, i_radius_half_s1}) * v_r);
    outer_r[0] <= outer_base - (metric_t'(px_r) <<< 3);
    outer_r[1] <= outer_base - (metric_t'(py_r) <<< 3);
    outer_r[2] <= outer_base + (metric_t'(px_r) <<< 3);
    outer_r[3] <= outer_base + (metric_t'(py_r) <<< 3);
  end

  // ---------------------------------------------------------------------------
  // Stage 3, all eight metrics
  // ---------------------------------------------------------------------------
  // Inner points are parked at the largest metric in QPSK mode, so the 8QAM
  // b2 and b1 sets give the QPSK b1 and b0 LLRs.
  metric_t       inner_base;
  metric_t [7:0] metric_r;

  assign inner_base = metric_t'({i_radius_in_sq_s2, 2'b00});

  always_ff @(posedge i_clk) begin
    metric_r[0] <= outer_r[0];
    metric_r[2] <= outer_r[1];
    metric_r[4] <= outer_r[2];
    metric_r[6] <= outer_r[3];
    metric_r[1] <= i_qpsk_s2 ? METRIC_MAX : inner_base - (metric_t'(pu_r) <<< 1);
    metric_r[3] <= i_qpsk_s2 ? METRIC_MAX : inner_base - (metric_t'(pv_r) <<< 1);
    metric_r[5] <= i_qpsk_s2 ? METRIC_MAX : inner_base + (metric_t'(pu_r) <<< 1);
    metric_r[7] <= i_qpsk_s2 ? METRIC_MAX : inner_base + (metric_t'(pv_r) <<< 1);
  end

  // ---------------------------------------------------------------------------
  // Stage 4, pair minima
  // ---------------------------------------------------------------------------
  function automatic metric_t min2(metric_t a, metric_t b);
    return (a < b) ? a : b;
  endfunction

  metric_t pair01_r;
  metric_t pair23_r;
  metric_t pair45_r;
  metric_t pair67_r;
  metric_t pair12_r;
  metric_t pair34_r;
  metric_t pair56_r;
  metric_t pair70_r;

  always_ff @(posedge i_clk) begin
    pair01_r <= min2(metric_r[0], metric_r[1]);
    pair23_r <= min2(metric_r[2], metric_r[3]);
    pair45_r <= min2(metric_r[4], metric_r[5]);
    pair67_r <= min2(metric_r[6], metric_r[7]);
    pair12_r <= min2(metric_r[1], metric_r[2]);
    pair34_r <= min2(metric_r[3], metric_r[4]);
    pair56_r <= min2(metric_r[5], metric_r[6]);
    pair70_r <= min2(metric_r[7], metric_r[0]);
  end

  // ---------------------------------------------------------------------------
  // Stage 5, set minima per bit
  // ---------------------------------------------------------------------------
  metric_t [2:0] one_r;
  metric_t [2:0] zero_r;

  always_ff @(posedge i_clk) begin
    one_r[0]  <= min2(pair12_r, pair56_r);
    zero_r[0] <= min2(pair70_r, pair34_r);
    one_r[1]  <= min2(pair23_r, pair45_r);
    zero_r[1] <= min2(pair01_r, pair67_r);
    one_r[2]  <= min2(pair45_r, pair67_r);
    zero_r[2] <= min2(pair01_r, pair23_r);
  end

  // ---------------------------------------------------------------------------
  // Stage 6, metric differences
  // ---------------------------------------------------------------------------
  metric_t [2:0] diff_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 3; b++) diff_r[b] <= one_r[b] - zero_r[b];
  end

  // ---------------------------------------------------------------------------
  // Stages 7 and 8, noise scaling
  // ---------------------------------------------------------------------------
  part_hi_t [2:0]                part_hi_r;
  logic     [2:0][PART_LO_W-1:0] part_lo_r;
  prod_t    [2:0]                prod_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 3; b++) begin
      part_hi_r[b] <= part_hi_t'($signed(
          diff_r[b][METRIC_W-1:SPLIT]
      ) * $signed(
          {1'b0, i_inv_var_s6}
      ));
      part_lo_r[b] <= PART_LO_W'(diff_r[b][SPLIT-1:0] * i_inv_var_s6);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 3; b++) begin
      prod_r[b] <= (prod_t'(part_hi_r[b]) <<< SPLIT) + prod_t'(part_lo_r[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9, output scale
  // ---------------------------------------------------------------------------
  scaled_t [2:0] scaled_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 3; b++) begin
      scaled_r[b] <= scaled_t'(prod_r[b] >>> (21 + 32'(i_shift_s8)));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10, round, saturate and mask
  // ---------------------------------------------------------------------------
  scaled_t [        2:0] rounded;
  llr_t    [        2:0] llr;
  logic    [3*LLR_W-1:0] llr_r;

  always_comb begin
    for (int b = 0; b < 3; b++) begin
      rounded[b] = (scaled_r[b] + SCALED_ONE) >>> 1;
      if (rounded[b] > SCALED_MAX) llr[b] = LLR_MAX;
      else if (rounded[b] < -SCALED_MAX) llr[b] = -LLR_MAX;
      else llr[b] = llr_t'(rounded[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_keep_s9) llr_r <= '0;
    else if (i_qpsk_s9) llr_r <= {llr_t'(0), llr[2], llr[1]};
    else llr_r <= {llr[2], llr[1], llr[0]};
  end

  assign o_llr = llr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The datapath has no reset, so the properties wait until every stage holds
  // values that entered after reset. Synthesis drops this counter.
  localparam int SETTLE = 10;
  logic [3:0] settle_r;
  logic       settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settle_r <= '0;
    else if (!settled) settle_r <= settle_r + 4'd1;
  end

  assign settled = settle_r == 4'(SETTLE);

  metric_t [2:0] nearest;

  always_comb begin
    for (int b = 0; b < 3; b++) nearest[b] = min2(one_r[b], zero_r[b]);
  end

  // Every bit splits the same eight points, so all three see one nearest point
  a_sets_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) !$isunknown(
      {one_r, zero_r}
  ) |-> nearest[0] == nearest[1] && nearest[1] == nearest[2]);
  a_qpsk_inner_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) i_qpsk_s2 === 1'b1 |=>
      metric_r[1] == METRIC_MAX && metric_r[3] == METRIC_MAX &&
      metric_r[5] == METRIC_MAX && metric_r[7] == METRIC_MAX);
  a_diff_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) !$isunknown(
      {one_r, zero_r}
  ) |=> diff_r[0][METRIC_W-1] == ($past(
      one_r[0]
  ) < $past(
      zero_r[0]
  )) && diff_r[1][METRIC_W-1] == ($past(
      one_r[1]
  ) < $past(
      zero_r[1]
  )) && diff_r[2][METRIC_W-1] == ($past(
      one_r[2]
  ) < $past(
      zero_r[2]
  )));
  a_llr_symmetric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) !$isunknown(
      llr_r
  ) |-> llr_r[0+:LLR_W] != {1'b1, {(LLR_W - 1) {1'b0}}} && llr_r[LLR_W+:LLR_W] !=
      {1'b1, {(LLR_W - 1) {1'b0}}} && llr_r[2*LLR_W+:LLR_W] != {1'b1, {(LLR_W - 1) {1'b0}}});
  a_masked_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) i_keep_s9 === 1'b0 |=> llr_r == '0);
  a_qpsk_no_b2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled) i_qpsk_s9 === 1'b1 |=> llr_r[2*LLR_W+:LLR_W] == '0);

endmodule
