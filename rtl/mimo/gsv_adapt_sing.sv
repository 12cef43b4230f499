// =============================================================================
// gsv_adapt_sing.sv : DC determinant singularity test
// =============================================================================

module gsv_adapt_sing
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    localparam int ENERGY_W = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  tap_set_t                i_taps,
    input  logic     [ENERGY_W-1:0] i_energy,
    input  logic     [         3:0] i_shift,
    output logic                    o_singular
);

  localparam int SUM_W = TAP_W + $clog2(MAX_TAPS);
  localparam int HALF_W = 16;
  localparam int MUL_W = 2 * HALF_W;
  localparam int DET_W = MUL_W + 2;

  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [MUL_W-1:0] mul_t;
  typedef logic signed [DET_W-1:0] det_t;

  function automatic half_t sat_half(input det_t value);
    if (value > det_t'(32767)) return half_t'(32767);
    if (value < det_t'(-32768)) return half_t'(-32768);
    return value[HALF_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // DC response of each filter
  // ---------------------------------------------------------------------------
  logic signed [3:0][SUM_W-1:0] dc_re;
  logic signed [3:0][SUM_W-1:0] dc_im;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    logic [MAX_TAPS-1:0][TAP_W-1:0] tap_re;
    logic [MAX_TAPS-1:0][TAP_W-1:0] tap_im;

    for (genvar i = 0; i < MAX_TAPS; i++) begin : g_tap
      assign tap_re[i] = i_taps[f][i].re;
      assign tap_im[i] = i_taps[f][i].im;
    end

    gsv_adder_tree #(
        .N    (MAX_TAPS),
        .IN_W (TAP_W),
        .OUT_W(SUM_W)
    ) u_re (
        .i_clk(i_clk),
        .i_in (tap_re),
        .o_sum(dc_re[f])
    );

    gsv_adder_tree #(
        .N    (MAX_TAPS),
        .IN_W (TAP_W),
        .OUT_W(SUM_W)
    ) u_im (
        .i_clk(i_clk),
        .i_in (tap_im),
        .o_sum(dc_im[f])
    );
  end

  // ---------------------------------------------------------------------------
  // det = Sxx Syy - Sxy Syx, on sums scaled by 1/8
  // ---------------------------------------------------------------------------
  half_t [3:0] s_re;
  half_t [3:0] s_im;

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      s_re[f] = half_t'($signed(dc_re[f]) >>> 3);
      s_im[f] = half_t'($signed(dc_im[f]) >>> 3);
    end
  end

  mul_t [1:0][3:0] mul_r;  // [diagonal, cross][rr, ii, ri, ir]

  always_ff @(posedge i_clk) begin
    mul_r[0][0] <= mul_t'(s_re[FILT_XX]) * mul_t'(s_re[FILT_YY]);
    mul_r[0][1] <= mul_t'(s_im[FILT_XX]) * mul_t'(s_im[FILT_YY]);
    mul_r[0][2] <= mul_t'(s_re[FILT_XX]) * mul_t'(s_im[FILT_YY]);
    mul_r[0][3] <= mul_t'(s_im[FILT_XX]) * mul_t'(s_re[FILT_YY]);
    mul_r[1][0] <= mul_t'(s_re[FILT_XY]) * mul_t'(s_re[FILT_YX]);
    mul_r[1][1] <= mul_t'(s_im[FILT_XY]) * mul_t'(s_im[FILT_YX]);
    mul_r[1][2] <= mul_t'(s_re[FILT_XY]) * mul_t'(s_im[FILT_YX]);
    mul_r[1][3] <= mul_t'(s_im[FILT_XY]) * mul_t'(s_re[FILT_YX]);
  end

  det_t [1:0] prod_re_r;
  det_t [1:0] prod_im_r;
  det_t       det_re_r;
  det_t       det_im_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      prod_re_r[k] <= det_t'(mul_r[k][0]) - det_t'(mul_r[k][1]);
      prod_im_r[k] <= det_t'(mul_r[k][2]) + det_t'(mul_r[k][3]);
    end
    det_re_r <= prod_re_r[0] - prod_re_r[1];
    det_im_r <= prod_im_r[0] - prod_im_r[1];
  end

  // ---------------------------------------------------------------------------
  // |det|^2 against the squared tap energy
  // ---------------------------------------------------------------------------
  half_t              det_half_re_r;
  half_t              det_half_im_r;
  logic  [ MUL_W-1:0] det_sq_re_r;
  logic  [ MUL_W-1:0] det_sq_im_r;
  logic  [ MUL_W-1:0] det_power_r;
  logic  [HALF_W-1:0] energy_half;
  logic  [ MUL_W-1:0] energy_sq_r;
  logic               singular_r;

  always_ff @(posedge i_clk) begin
    det_half_re_r <= sat_half(det_re_r >>> 4);
    det_half_im_r <= sat_half(det_im_r >>> 4);
    det_sq_re_r   <= MUL_W'(det_half_re_r * det_half_re_r);
    det_sq_im_r   <= MUL_W'(det_half_im_r * det_half_im_r);
    det_power_r   <= MUL_W'((33'(det_sq_re_r) + 33'(det_sq_im_r)) >> 4);
  end

  assign energy_half = (i_energy > ENERGY_W'(16'hffff)) ? 16'hffff : i_energy[HALF_W-1:0];

  always_ff @(posedge i_clk) begin
    energy_sq_r <= energy_half * energy_half;
    singular_r  <= det_power_r < (energy_sq_r >> i_shift);
  end

  assign o_singular = singular_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Cycles since reset, for checks that need the pipeline flushed first
  localparam int FILL = 1 + $clog2(8) + 1 + $clog2(MAX_TAPS) + 1;
  logic [3:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else if (int'(fill_r) != FILL) fill_r <= fill_r + 1'b1;
  end

  a_energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(fill_r) == FILL |-> !i_energy[ENERGY_W-1]);

endmodule
