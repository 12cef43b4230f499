// =============================================================================
// gsv_mimo_fir.sv : real or imaginary part of one filter
// =============================================================================

module gsv_mimo_fir
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter bit IMAG  = 1'b0,
    parameter int SUM_W = 32
) (
    input  logic                    i_clk,
    input  tap_row_t                i_taps,
    input  smp_t     [MAX_TAPS-1:0] i_win,
    output logic     [   SUM_W-1:0] o_sum
);

  localparam int PROD_W = SMP_W + TAP_W;
  localparam int TERM_W = PROD_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  // The real part takes re x re and im x im, the imaginary part re x im and
  // im x re.
  prod_t [MAX_TAPS-1:0] first_r;
  prod_t [MAX_TAPS-1:0] second_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MAX_TAPS; i++) begin
      if (IMAG) begin
        first_r[i]  <= prod_t'(i_taps[i].re) * prod_t'(i_win[i].im);
        second_r[i] <= prod_t'(i_taps[i].im) * prod_t'(i_win[i].re);
      end else begin
        first_r[i]  <= prod_t'(i_taps[i].re) * prod_t'(i_win[i].re);
        second_r[i] <= prod_t'(i_taps[i].im) * prod_t'(i_win[i].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  logic [MAX_TAPS-1:0][TERM_W-1:0] term_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MAX_TAPS; i++) begin
      if (IMAG) term_r[i] <= term_t'(first_r[i]) + term_t'(second_r[i]);
      else term_r[i] <= term_t'(first_r[i]) - term_t'(second_r[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the taps
  // ---------------------------------------------------------------------------
  gsv_adder_tree #(
      .N    (MAX_TAPS),
      .IN_W (TERM_W),
      .OUT_W(SUM_W)
  ) u_tree (
      .i_clk(i_clk),
      .i_in (term_r),
      .o_sum(o_sum)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The tree must not wrap its sum
  a_sum_width :
  assert property (@(posedge i_clk) SUM_W >= TERM_W + $clog2(MAX_TAPS));

endmodule
