// =============================================================================
// gsv_tr_ted_det.sv : Gardner detector window and tone-matrix determinant
// =============================================================================

module gsv_tr_ted_det
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int BEAT_W = 24,
    parameter int DET_W = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic        [      7:0][BEAT_W-1:0] i_beat,
    input  logic        [      7:0]             i_gain,
    output logic signed [DET_W-1:0]             o_det_re,
    output logic signed [DET_W-1:0]             o_det_im,
    output logic signed [DET_W-1:0]             o_trace_re,
    output logic signed [DET_W-1:0]             o_trace_im,
    output logic                                o_det_valid
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int IN_N = 2 * P + 1;
  localparam int TREE_LAT = $clog2(IN_N);
  localparam int WIN = (P >= 128) ? 1 : 128 / P;
  localparam int ACC_W = BEAT_W + $clog2(WIN) + 1;
  localparam int NORM_W = 15;
  localparam int GAIN_W = NORM_W + 9;
  localparam int DET_FULL_W = 2 * NORM_W + 4;
  localparam int SUMS = 8;

  typedef logic signed [BEAT_W-1:0] beat_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [GAIN_W-1:0] quad_t;
  typedef logic signed [NORM_W:0] elem_t;
  typedef logic signed [DET_FULL_W-1:0] full_t;

  // sums: 0 Ixx, 1 Iyy, 2 Ixy re, 3 Ixy im, 4 Qxx, 5 Qyy, 6 Qxy re, 7 Qxy im
  typedef acc_t [SUMS-1:0] sums_t;

  beat_t [SUMS-1:0] beat_sum;

  assign beat_sum = i_beat;

  // ---------------------------------------------------------------------------
  // Valid pipe from the detector input to the beat sums
  // ---------------------------------------------------------------------------
  localparam int HEAD = 4;

  logic [HEAD+TREE_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[HEAD+TREE_LAT-2:0], i_valid};
  end

  // ---------------------------------------------------------------------------
  // Sliding window over WIN beats
  // ---------------------------------------------------------------------------
  logic beat_valid;
  sums_t beat_wide;
  sums_t diff_r;
  sums_t acc_r;
  logic diff_valid_r;
  logic acc_valid_r;
  sums_t [WIN-1:0] past_r;

  assign beat_valid = valid_r[HEAD+TREE_LAT-2];

  always_comb begin
    for (int k = 0; k < SUMS; k++) beat_wide[k] = ACC_W'(beat_sum[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_r       <= '0;
      diff_r       <= '0;
      acc_r        <= '0;
      diff_valid_r <= 1'b0;
      acc_valid_r  <= 1'b0;
    end else begin
      diff_valid_r <= beat_valid;
      acc_valid_r  <= diff_valid_r;
      if (beat_valid) begin
        past_r[0] <= beat_wide;
        for (int w = 1; w < WIN; w++) past_r[w] <= past_r[w-1];
        for (int k = 0; k < SUMS; k++) diff_r[k] <= beat_wide[k] - past_r[WIN-1][k];
      end
      if (diff_valid_r) begin
        for (int k = 0; k < SUMS; k++) acc_r[k] <= acc_r[k] + diff_r[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block-floating normalization to NORM_W bits
  // ---------------------------------------------------------------------------
  localparam int ACC_SH_W = $clog2(ACC_W);

  function automatic logic [ACC_SH_W-1:0] acc_shift(sums_t values);
    norm_spread_t spread;
    spread = '0;
    for (int k = 0; k < SUMS; k++) spread |= norm_spread(NORM_IN_W'(values[k]));
    return ACC_SH_W'(norm_shift(spread, NORM_W));
  endfunction

  sums_t                acc_d_r;
  logic  [ACC_SH_W-1:0] acc_sh_r;
  norm_t [    SUMS-1:0] norm_r;

  always_ff @(posedge i_clk) begin
    acc_d_r  <= acc_r;
    acc_sh_r <= acc_shift(acc_r);
    for (int k = 0; k < SUMS; k++) norm_r[k] <= NORM_W'(acc_d_r[k] >>> acc_sh_r);
  end

  // ---------------------------------------------------------------------------
  // Tone matrix, M = I + j (gain / 256) Q
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [NORM_W:0] re;
    logic signed [NORM_W:0] im;
  } cplx_t;

  quad_t [3:0] quad_r;
  norm_t [3:0] inph_r;
  cplx_t       m_xx_r;
  cplx_t       m_yy_r;
  cplx_t       m_xy_r;
  cplx_t       m_yx_r;
  elem_t [3:0] quad_s;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      quad_r[k] <= GAIN_W'(norm_r[4+k]) * GAIN_W'({1'b0, i_gain});
      inph_r[k] <= norm_r[k];
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) quad_s[k] = (NORM_W + 1)'(quad_r[k] >>> 8);
  end

  always_ff @(posedge i_clk) begin
    m_xx_r.re <= (NORM_W + 1)'(inph_r[0]);
    m_xx_r.im <= quad_s[0];
    m_yy_r.re <= (NORM_W + 1)'(inph_r[1]);
    m_yy_r.im <= quad_s[1];
    m_xy_r.re <= (NORM_W + 1)'(inph_r[2]) - quad_s[3];
    m_xy_r.im <= (NORM_W + 1)'(inph_r[3]) + quad_s[2];
    m_yx_r.re <= (NORM_W + 1)'(inph_r[2]) + quad_s[3];
    m_yx_r.im <= quad_s[2] - (NORM_W + 1)'(inph_r[3]);
  end

  // ---------------------------------------------------------------------------
  // Determinant, Mxx Myy - Mxy Myx
  // ---------------------------------------------------------------------------
  full_t       [           3:0] diag_r;
  full_t       [           3:0] cross_r;
  full_t       [           3:0] part_r;
  logic signed [DET_FULL_W-1:0] det_re_r;
  logic signed [DET_FULL_W-1:0] det_im_r;

  function automatic logic signed [DET_FULL_W-1:0] cmul(logic signed [NORM_W:0] a,
                                                        logic signed [NORM_W:0] b);
    return DET_FULL_W'(a) * DET_FULL_W'(b);
  endfunction

  always_ff @(posedge i_clk) begin
    diag_r[0]  <= cmul(m_xx_r.re, m_yy_r.re);
    diag_r[1]  <= cmul(m_xx_r.im, m_yy_r.im);
    diag_r[2]  <= cmul(m_xx_r.re, m_yy_r.im);
    diag_r[3]  <= cmul(m_xx_r.im, m_yy_r.re);
    cross_r[0] <= cmul(m_xy_r.re, m_yx_r.re);
    cross_r[1] <= cmul(m_xy_r.im, m_yx_r.im);
    cross_r[2] <= cmul(m_xy_r.re, m_yx_r.im);
    cross_r[3] <= cmul(m_xy_r.im, m_yx_r.re);
    part_r[0]  <= diag_r[0] - diag_r[1];
    part_r[1]  <= cross_r[0] - cross_r[1];
    part_r[2]  <= diag_r[2] + diag_r[3];
    part_r[3]  <= cross_r[2] + cross_r[3];
    det_re_r   <= part_r[0] - part_r[1];
    det_im_r   <= part_r[2] - part_r[3];
  end

  // ---------------------------------------------------------------------------
  // Trace, Mxx + Myy, alongside the determinant
  // ---------------------------------------------------------------------------
  // The trace is the sum of the two principal-state tones, so its angle gives
  // the timing modulo one symbol where the determinant gives it modulo T/2.
  localparam int TRACE_DEPTH = 5;

  cplx_t [TRACE_DEPTH-1:0] trace_r;

  always_ff @(posedge i_clk) begin
    trace_r[0].re <= (m_xx_r.re >>> 1) + (m_yy_r.re >>> 1);
    trace_r[0].im <= (m_xx_r.im >>> 1) + (m_yy_r.im >>> 1);
    for (int s = 1; s < TRACE_DEPTH; s++) trace_r[s] <= trace_r[s-1];
  end

  // ---------------------------------------------------------------------------
  // Determinant to DET_W bits and its angle
  // ---------------------------------------------------------------------------
  localparam int DET_SH_W = $clog2(DET_FULL_W);

  logic        [  DET_SH_W-1:0] det_sh_r;
  logic signed [DET_FULL_W-1:0] det_re_d_r;
  logic signed [DET_FULL_W-1:0] det_im_d_r;
  logic signed [     DET_W-1:0] det_n_re_r;
  logic signed [     DET_W-1:0] det_n_im_r;

  logic        [  DET_SH_W-1:0] det_sh_nxt;

  always_comb begin
    logic [DET_FULL_W-1:0] spread;
    spread = (det_re_r ^ (det_re_r << 1)) | (det_im_r ^ (det_im_r << 1));
    det_sh_nxt = '0;
    for (int b = 0; b < DET_FULL_W; b++) begin
      if (spread[b] && b > DET_W - 1) det_sh_nxt = DET_SH_W'(b - (DET_W - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    det_sh_r   <= det_sh_nxt;
    det_re_d_r <= det_re_r;
    det_im_d_r <= det_im_r;
    det_n_re_r <= DET_W'(det_re_d_r >>> det_sh_r);
    det_n_im_r <= DET_W'(det_im_d_r >>> det_sh_r);
  end

  // ---------------------------------------------------------------------------
  // Valid pipe from the window sum to the determinant output
  // ---------------------------------------------------------------------------
  localparam int TAIL = 9;
  /* verilator lint_off UNUSEDPARAM */  // read by the caller
  localparam int LATENCY = HEAD + TREE_LAT + 1 + TAIL;
  /* verilator lint_on UNUSEDPARAM */

  logic [TAIL-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tail_r <= '0;
    else tail_r <= {tail_r[TAIL-2:0], acc_valid_r};
  end

  assign o_det_re    = det_n_re_r;
  assign o_det_im    = det_n_im_r;
  assign o_trace_re  = DET_W'(trace_r[TRACE_DEPTH-1].re);
  assign o_trace_im  = DET_W'(trace_r[TRACE_DEPTH-1].im);
  assign o_det_valid = tail_r[TAIL-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_norm_width :
  assert property (@(posedge i_clk) ACC_W <= NORM_IN_W);
  a_det_shift_range :
  assert property (@(posedge i_clk) int'(det_sh_nxt) <= DET_FULL_W - DET_W);

endmodule
