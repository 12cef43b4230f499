// =============================================================================
// gsv_tr_ted_diag.sv : Gardner detector diagonal matrix terms
// =============================================================================

module gsv_tr_ted_diag #(
    parameter int LANES  = 33,
    parameter int IN_W   = 9,
    parameter int PROD_W = 17,
    parameter int TERM_W = 19
) (
    input  logic                                i_clk,
    input  logic        [LANES-1:0][2*IN_W-1:0] i_a,
    input  logic        [LANES-1:0][2*IN_W-1:0] i_b,
    output logic signed [LANES-1:0][TERM_W-1:0] o_term
);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
  } cplx_t;

  cplx_t [LANES-1:0] a;
  cplx_t [LANES-1:0] b;

  assign a = i_a;
  assign b = i_b;

  // ---------------------------------------------------------------------------
  // Re(a conj(b)) per lane
  // ---------------------------------------------------------------------------
  prod_t [LANES-1:0] prod_re_r;
  prod_t [LANES-1:0] prod_im_r;
  term_t [LANES-1:0] term_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      prod_re_r[j] <= PROD_W'(a[j].re) * PROD_W'(b[j].re);
      prod_im_r[j] <= PROD_W'(a[j].im) * PROD_W'(b[j].im);
      term_r[j]    <= TERM_W'(prod_re_r[j]) + TERM_W'(prod_im_r[j]);
    end
  end

  assign o_term = term_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A lane that the detector masks gives a zero term. The other factor is
  // not reset, so the check waits until it is known.
  for (genvar j = 0; j < LANES; j++) begin : g_check
    a_masked_zero :
    assert property (@(posedge i_clk) i_a[j] == '0 && !$isunknown(i_b[j]) |-> ##2 o_term[j] == '0);
  end

endmodule
