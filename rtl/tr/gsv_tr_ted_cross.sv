// =============================================================================
// gsv_tr_ted_cross.sv : Gardner detector off-diagonal matrix terms
// =============================================================================

module gsv_tr_ted_cross #(
    parameter int LANES  = 33,
    parameter int PAIRS  = 1,
    parameter int IN_W   = 9,
    parameter int PROD_W = 17,
    parameter int TERM_W = 19
) (
    input  logic                                            i_clk,
    input  logic        [PAIRS-1:0][ LANES-1:0][2*IN_W-1:0] i_a,
    input  logic        [PAIRS-1:0][ LANES-1:0][2*IN_W-1:0] i_b,
    output logic signed [LANES-1:0][TERM_W-1:0]             o_re,
    output logic signed [LANES-1:0][TERM_W-1:0]             o_im
);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
  } cplx_t;

  typedef struct packed {
    prod_t rr;
    prod_t ii;
    prod_t ir;
    prod_t ri;
  } prods_t;

  cplx_t [PAIRS-1:0][LANES-1:0] a;
  cplx_t [PAIRS-1:0][LANES-1:0] b;

  assign a = i_a;
  assign b = i_b;

  // ---------------------------------------------------------------------------
  // Sum over the pairs of a conj(b) per lane
  // ---------------------------------------------------------------------------
  prods_t [PAIRS-1:0][LANES-1:0] prod_r;
  term_t  [LANES-1:0]            re_r;
  term_t  [LANES-1:0]            im_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      for (int j = 0; j < LANES; j++) begin
        prod_r[k][j].rr <= PROD_W'(a[k][j].re) * PROD_W'(b[k][j].re);
        prod_r[k][j].ii <= PROD_W'(a[k][j].im) * PROD_W'(b[k][j].im);
        prod_r[k][j].ir <= PROD_W'(a[k][j].im) * PROD_W'(b[k][j].re);
        prod_r[k][j].ri <= PROD_W'(a[k][j].re) * PROD_W'(b[k][j].im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      term_t re;
      term_t im;
      re = '0;
      im = '0;
      for (int k = 0; k < PAIRS; k++) begin
        re = re + TERM_W'(prod_r[k][j].rr) + TERM_W'(prod_r[k][j].ii);
        im = im + TERM_W'(prod_r[k][j].ir) - TERM_W'(prod_r[k][j].ri);
      end
      re_r[j] <= re;
      im_r[j] <= im;
    end
  end

  assign o_re = re_r;
  assign o_im = im_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A lane that the detector masks gives zero terms. The other factors are
  // not reset, so the check waits until they are known.
  for (genvar j = 0; j < LANES; j++) begin : g_check
    logic [PAIRS-1:0][2*IN_W-1:0] lane_a;
    logic [PAIRS-1:0][2*IN_W-1:0] lane_b;

    for (genvar k = 0; k < PAIRS; k++) begin : g_pair
      assign lane_a[k] = i_a[k][j];
      assign lane_b[k] = i_b[k][j];
    end

    a_masked_zero :
    assert property (@(posedge i_clk) lane_a == '0 && !$isunknown(
        lane_b
    ) |-> ##2
      (o_re[j] == '0 && o_im[j] == '0));
  end

endmodule
