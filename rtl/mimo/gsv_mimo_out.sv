// =============================================================================
// gsv_mimo_out.sv : output sum, rounding and saturation
// =============================================================================

module gsv_mimo_out
  import gsv_pkg::*;
#(
    parameter int SUM_W = 32,
    parameter int FILL  = 10   // cycles from reset until the rounded sum is known
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [1:0][SUM_W-1:0] i_sum_re,
    input  logic [1:0][SUM_W-1:0] i_sum_im,
    output sym_t                  o_sym
);

  localparam int OUT_SHIFT = 10;

  localparam logic signed [SUM_W-1:0] SYM_MAX = SUM_W'((1 <<< (SYM_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SUM_LIMIT = SUM_W'(1 << 21);
  localparam logic signed [SUM_W-1:0] SYM_MIN = -SUM_W'(1 <<< (SYM_W - 1));

  // ---------------------------------------------------------------------------
  // Sum of the two filters
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    sum_re_r <= i_sum_re[0] + i_sum_re[1];
    sum_im_r <= i_sum_im[0] + i_sum_im[1];
  end

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] round_re_r;
  logic signed [SUM_W-1:0] round_im_r;
  sym_t                    sym_r;

  always_ff @(posedge i_clk) begin
    round_re_r <= (sum_re_r + SUM_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    round_im_r <= (sum_im_r + SUM_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    if (round_re_r > SYM_MAX) sym_r.re <= SYM_MAX[SYM_W-1:0];
    else if (round_re_r < SYM_MIN) sym_r.re <= SYM_MIN[SYM_W-1:0];
    else sym_r.re <= round_re_r[SYM_W-1:0];

    if (round_im_r > SYM_MAX) sym_r.im <= SYM_MAX[SYM_W-1:0];
    else if (round_im_r < SYM_MIN) sym_r.im <= SYM_MIN[SYM_W-1:0];
    else sym_r.im <= round_im_r[SYM_W-1:0];
  end

  assign o_sym = sym_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [3:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else if (int'(fill_r) != FILL) fill_r <= fill_r + 1'b1;
  end

  // The 62-term sum cannot overflow, so the rounded value stays within 21 bits.
  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(fill_r) == FILL |->
      round_re_r < SUM_LIMIT && round_re_r > -SUM_LIMIT &&
      round_im_r < SUM_LIMIT && round_im_r > -SUM_LIMIT);

  a_fill_width :
  assert property (@(posedge i_clk) FILL < 16);

endmodule
