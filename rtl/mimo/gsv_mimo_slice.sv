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

  localparam int SUM_W = 32;
  localparam int LATENCY = 2 + $clog2(MAX_TAPS) + 3;

  smp_t [1:0][MAX_TAPS-1:0] win;

  assign win[0] = i_win_x;
  assign win[1] = i_win_y;

  // ---------------------------------------------------------------------------
  // Filters, output a from input b
  // ---------------------------------------------------------------------------
  logic [1:0][1:0][SUM_W-1:0] sum_re;
  logic [1:0][1:0][SUM_W-1:0] sum_im;

  for (genvar a = 0; a < 2; a++) begin : g_out
    for (genvar b = 0; b < 2; b++) begin : g_in
      gsv_mimo_fir #(
          .IMAG (1'b0),
          .SUM_W(SUM_W)
      ) u_re (
          .i_clk (i_clk),
          .i_taps(i_taps[2*a+b]),
          .i_win (win[b]),
          .o_sum (sum_re[a][b])
      );

      gsv_mimo_fir #(
          .IMAG (1'b1),
          .SUM_W(SUM_W)
      ) u_im (
          .i_clk (i_clk),
          .i_taps(i_taps[2*a+b]),
          .i_win (win[b]),
          .o_sum (sum_im[a][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  gsv_mimo_out #(
      .SUM_W(SUM_W),
      .FILL (LATENCY)
  ) u_out_x (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sum_re(sum_re[0]),
      .i_sum_im(sum_im[0]),
      .o_sym   (o_x)
  );

  gsv_mimo_out #(
      .SUM_W(SUM_W),
      .FILL (LATENCY)
  ) u_out_y (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sum_re(sum_re[1]),
      .i_sum_im(sum_im[1]),
      .o_sym   (o_y)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_win_x, i_win_y, i_taps}
  ) |-> ##LATENCY !$isunknown(
      {o_x, o_y}
  ));

endmodule
