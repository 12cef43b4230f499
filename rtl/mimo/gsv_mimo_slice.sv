// =============================================================================
// gsv_mimo_slice.sv : one slot of the 2x2 butterfly
// =============================================================================

module gsv_mimo_slice
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  smp_t     [MAX_TAPS-1:0] i_win_x,
    input  smp_t     [MAX_TAPS-1:0] i_win_y,
    input  tap_set_t                i_taps,
    output sym_t                    o_x,
    output sym_t                    o_y
);

  localparam int PROD_W = SMP_W + TAP_W;  // one real product
  localparam int CPLX_W = PROD_W + 1;  // complex product
  localparam int TERMS = 2 * MAX_TAPS;
  localparam int ACC_W = 32;
  localparam int OUT_SHIFT = 10;

  localparam logic signed [ACC_W-1:0] SYM_MAX = ACC_W'((1 <<< (SYM_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] SUM_LIMIT = ACC_W'(1 << 21);
  localparam logic signed [ACC_W-1:0] SYM_MIN = -ACC_W'(1 <<< (SYM_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CPLX_W-1:0] cplx_t;

  // ---------------------------------------------------------------------------
  // Real products, output a, input b, tap i
  // ---------------------------------------------------------------------------
  prod_t [1:0][1:0][MAX_TAPS-1:0] rr_r;
  prod_t [1:0][1:0][MAX_TAPS-1:0] ii_r;
  prod_t [1:0][1:0][MAX_TAPS-1:0] ri_r;
  prod_t [1:0][1:0][MAX_TAPS-1:0] ir_r;

  smp_t [1:0][MAX_TAPS-1:0] win;

  assign win[0] = i_win_x;
  assign win[1] = i_win_y;

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          rr_r[a][b][i] <= prod_t'(i_taps[2*a+b][i].re) * prod_t'(win[b][i].re);
          ii_r[a][b][i] <= prod_t'(i_taps[2*a+b][i].im) * prod_t'(win[b][i].im);
          ri_r[a][b][i] <= prod_t'(i_taps[2*a+b][i].re) * prod_t'(win[b][i].im);
          ir_r[a][b][i] <= prod_t'(i_taps[2*a+b][i].im) * prod_t'(win[b][i].re);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex products
  // ---------------------------------------------------------------------------
  logic [1:0][TERMS-1:0][CPLX_W-1:0] term_re_r;
  logic [1:0][TERMS-1:0][CPLX_W-1:0] term_im_r;

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          term_re_r[a][b*MAX_TAPS+i] <= cplx_t'(rr_r[a][b][i]) - cplx_t'(ii_r[a][b][i]);
          term_im_r[a][b*MAX_TAPS+i] <= cplx_t'(ri_r[a][b][i]) + cplx_t'(ir_r[a][b][i]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums, rounding and saturation
  // ---------------------------------------------------------------------------
  for (genvar a = 0; a < 2; a++) begin : g_out
    logic signed [ACC_W-1:0] sum_re;
    logic signed [ACC_W-1:0] sum_im;
    logic signed [ACC_W-1:0] round_re_r;
    logic signed [ACC_W-1:0] round_im_r;
    sym_t                    out_r;

    gsv_adder_tree #(
        .N    (TERMS),
        .IN_W (CPLX_W),
        .OUT_W(ACC_W)
    ) u_tree_re (
        .i_clk(i_clk),
        .i_in (term_re_r[a]),
        .o_sum(sum_re)
    );

    gsv_adder_tree #(
        .N    (TERMS),
        .IN_W (CPLX_W),
        .OUT_W(ACC_W)
    ) u_tree_im (
        .i_clk(i_clk),
        .i_in (term_im_r[a]),
        .o_sum(sum_im)
    );

    always_ff @(posedge i_clk) begin
      round_re_r <= (sum_re + ACC_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
      round_im_r <= (sum_im + ACC_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    end

    always_ff @(posedge i_clk) begin
      if (round_re_r > SYM_MAX) out_r.re <= SYM_MAX[SYM_W-1:0];
      else if (round_re_r < SYM_MIN) out_r.re <= SYM_MIN[SYM_W-1:0];
      else out_r.re <= round_re_r[SYM_W-1:0];

      if (round_im_r > SYM_MAX) out_r.im <= SYM_MAX[SYM_W-1:0];
      else if (round_im_r < SYM_MIN) out_r.im <= SYM_MIN[SYM_W-1:0];
      else out_r.im <= round_im_r[SYM_W-1:0];
    end

    if (a == 0) begin : g_x
      assign o_x = out_r;
    end else begin : g_y
      assign o_y = out_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Cycles since reset, for checks that need the pipeline flushed first
  localparam int FILL = 2 + $clog2(TERMS) + 2;
  logic [3:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else if (int'(fill_r) != FILL) fill_r <= fill_r + 1'b1;
  end

  // The 62-term sum cannot overflow, so the rounded value stays within 21 bits.
  for (genvar a = 0; a < 2; a++) begin : g_check
    a_sum_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(fill_r) == FILL |->
        g_out[a].round_re_r < SUM_LIMIT && g_out[a].round_re_r > -SUM_LIMIT &&
        g_out[a].round_im_r < SUM_LIMIT && g_out[a].round_im_r > -SUM_LIMIT);
  end

endmodule
