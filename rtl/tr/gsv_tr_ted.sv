// =============================================================================
// gsv_tr_ted.sv : polarization-diverse Gardner detector
// =============================================================================

module gsv_tr_ted
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12,
    parameter int DET_W = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic        [$clog2(2*P+2)-1:0] i_count,
    input  logic                            i_parity,
    input  smp_t        [            2*P:0] i_x,
    input  smp_t        [            2*P:0] i_y,
    input  logic        [              7:0] i_gain,
    output logic                            o_valid,
    output logic signed [      ANGLE_W-1:0] o_angle,
    output logic signed [        DET_W-1:0] o_det_re,
    output logic signed [        DET_W-1:0] o_det_im,
    output logic signed [        DET_W-1:0] o_trace_re,
    output logic signed [        DET_W-1:0] o_trace_im,
    output logic                            o_det_valid
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int IN_N = 2 * P + 1;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int TED_W = 8;
  localparam int DIF_W = TED_W + 1;
  localparam int PROD_W = TED_W + DIF_W;
  localparam int TERM_W = PROD_W + 2;
  localparam int TREE_LAT = $clog2(IN_N);
  localparam int BEAT_W = TERM_W + TREE_LAT;
  localparam int WIN = (P >= 128) ? 1 : 128 / P;
  localparam int ACC_W = BEAT_W + $clog2(WIN) + 1;
  localparam int NORM_W = 15;
  localparam int GAIN_W = NORM_W + 9;
  localparam int DET_FULL_W = 2 * NORM_W + 4;
  localparam int SUMS = 8;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [BEAT_W-1:0] beat_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [GAIN_W-1:0] quad_t;
  typedef logic signed [NORM_W:0] elem_t;
  typedef logic signed [DET_FULL_W-1:0] full_t;

  typedef struct packed {
    logic signed [TED_W-1:0] re;
    logic signed [TED_W-1:0] im;
  } ted_t;

  typedef struct packed {
    logic signed [DIF_W-1:0] re;
    logic signed [DIF_W-1:0] im;
  } dif_t;

  // sums: 0 Ixx, 1 Iyy, 2 Ixy re, 3 Ixy im, 4 Qxx, 5 Qyy, 6 Qxy re, 7 Qxy im
  typedef acc_t [SUMS-1:0] sums_t;

  function automatic ted_t narrow(smp_t value);
    ted_t out;
    out.re = value.re[SMP_W-1-:TED_W];
    out.im = value.im[SMP_W-1-:TED_W];
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample run with the last two samples of the previous beat
  // ---------------------------------------------------------------------------
  ted_t [IN_N+1:0] run_x;
  ted_t [IN_N+1:0] run_y;
  ted_t [     1:0] hist_x_r;
  ted_t [     1:0] hist_y_r;

  always_comb begin
    run_x[0] = hist_x_r[1];
    run_x[1] = hist_x_r[0];
    run_y[0] = hist_y_r[1];
    run_y[1] = hist_y_r[0];
    for (int i = 0; i < IN_N; i++) begin
      run_x[i+2] = narrow(i_x[i]);
      run_y[i+2] = narrow(i_y[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_x_r <= '0;
      hist_y_r <= '0;
    end else if (i_valid) begin
      case (i_count)
        CNT_W'(2 * P - 1): begin
          hist_x_r <= {run_x[2*P-1], run_x[2*P]};
          hist_y_r <= {run_y[2*P-1], run_y[2*P]};
        end
        CNT_W'(2 * P + 1): begin
          hist_x_r <= {run_x[2*P+1], run_x[2*P+2]};
          hist_y_r <= {run_y[2*P+1], run_y[2*P+2]};
        end
        default: begin
          hist_x_r <= {run_x[2*P], run_x[2*P+1]};
          hist_y_r <= {run_y[2*P], run_y[2*P+1]};
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Centre samples, neighbour differences and running-parity signs
  // ---------------------------------------------------------------------------
  // Term j is centred on run entry j + 1. Its sample index in the stream is
  // one less than that of input sample j, so its sign is set by the running
  // parity and never by j alone. The sign and the slot mask are applied to
  // one factor of every product, so the terms need no negation.
  dif_t [IN_N-1:0] cen_x_r;
  dif_t [IN_N-1:0] cen_y_r;
  dif_t [IN_N-1:0] dif_y_r;
  dif_t [IN_N-1:0] sgn_x_r;
  dif_t [IN_N-1:0] sgn_y_r;
  dif_t [IN_N-1:0] sgn_dif_x_r;

  function automatic dif_t widen(ted_t value);
    dif_t out;
    out.re = DIF_W'(value.re);
    out.im = DIF_W'(value.im);
    return out;
  endfunction

  function automatic dif_t signed_copy(dif_t value, logic used, logic negate);
    dif_t out;
    out.re = !used ? '0 : negate ? -value.re : value.re;
    out.im = !used ? '0 : negate ? -value.im : value.im;
    return out;
  endfunction

  function automatic dif_t neighbours(ted_t earlier, ted_t later);
    dif_t out;
    out.re = DIF_W'(earlier.re) - DIF_W'(later.re);
    out.im = DIF_W'(earlier.im) - DIF_W'(later.im);
    return out;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < IN_N; j++) begin
      logic used;
      logic negate;
      used   = j < int'(i_count);
      negate = ~(i_parity ^ 1'(j));
      cen_x_r[j] <= widen(run_x[j+1]);
      cen_y_r[j] <= widen(run_y[j+1]);
      dif_y_r[j] <= neighbours(run_y[j], run_y[j+2]);
      sgn_x_r[j] <= signed_copy(widen(run_x[j+1]), used, negate);
      sgn_y_r[j] <= signed_copy(widen(run_y[j+1]), used, negate);
      sgn_dif_x_r[j] <= used ? (negate ? neighbours(
          run_x[j+2], run_x[j]
      ) : neighbours(
          run_x[j], run_x[j+2]
      )) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // 0..7 in-phase, 8..11 Qxx and Qyy, 12..19 Qxy
  localparam int PRODS = 20;

  prod_t [IN_N-1:0][PRODS-1:0] prod_r;

  function automatic prod_t mul(logic signed [DIF_W-1:0] a, logic signed [DIF_W-1:0] b);
    return PROD_W'(a) * PROD_W'(b);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < IN_N; j++) begin
      prod_r[j][0]  <= mul(sgn_x_r[j].re, cen_x_r[j].re);
      prod_r[j][1]  <= mul(sgn_x_r[j].im, cen_x_r[j].im);
      prod_r[j][2]  <= mul(sgn_y_r[j].re, cen_y_r[j].re);
      prod_r[j][3]  <= mul(sgn_y_r[j].im, cen_y_r[j].im);
      prod_r[j][4]  <= mul(sgn_x_r[j].re, cen_y_r[j].re);
      prod_r[j][5]  <= mul(sgn_x_r[j].im, cen_y_r[j].im);
      prod_r[j][6]  <= mul(sgn_x_r[j].im, cen_y_r[j].re);
      prod_r[j][7]  <= mul(sgn_x_r[j].re, cen_y_r[j].im);
      prod_r[j][8]  <= mul(sgn_dif_x_r[j].re, cen_x_r[j].re);
      prod_r[j][9]  <= mul(sgn_dif_x_r[j].im, cen_x_r[j].im);
      prod_r[j][10] <= mul(dif_y_r[j].re, sgn_y_r[j].re);
      prod_r[j][11] <= mul(dif_y_r[j].im, sgn_y_r[j].im);
      prod_r[j][12] <= mul(sgn_dif_x_r[j].re, cen_y_r[j].re);
      prod_r[j][13] <= mul(sgn_dif_x_r[j].im, cen_y_r[j].im);
      prod_r[j][14] <= mul(sgn_x_r[j].re, dif_y_r[j].re);
      prod_r[j][15] <= mul(sgn_x_r[j].im, dif_y_r[j].im);
      prod_r[j][16] <= mul(sgn_dif_x_r[j].im, cen_y_r[j].re);
      prod_r[j][17] <= mul(sgn_dif_x_r[j].re, cen_y_r[j].im);
      prod_r[j][18] <= mul(sgn_x_r[j].im, dif_y_r[j].re);
      prod_r[j][19] <= mul(sgn_x_r[j].re, dif_y_r[j].im);
    end
  end

  // ---------------------------------------------------------------------------
  // Terms per sample
  // ---------------------------------------------------------------------------
  term_t [SUMS-1:0][IN_N-1:0] term_r;

  function automatic term_t ext(prod_t value);
    return TERM_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < IN_N; j++) begin
      term_r[0][j] <= ext(prod_r[j][0]) + ext(prod_r[j][1]);
      term_r[1][j] <= ext(prod_r[j][2]) + ext(prod_r[j][3]);
      term_r[2][j] <= ext(prod_r[j][4]) + ext(prod_r[j][5]);
      term_r[3][j] <= ext(prod_r[j][6]) - ext(prod_r[j][7]);
      term_r[4][j] <= (ext(prod_r[j][8]) + ext(prod_r[j][9])) <<< 1;
      term_r[5][j] <= (ext(prod_r[j][10]) + ext(prod_r[j][11])) <<< 1;
      term_r[6][j] <= ext(
          prod_r[j][12]
      ) + ext(
          prod_r[j][13]
      ) + ext(
          prod_r[j][14]
      ) + ext(
          prod_r[j][15]
      );
      term_r[7][j] <= ext(
          prod_r[j][16]
      ) - ext(
          prod_r[j][17]
      ) + ext(
          prod_r[j][18]
      ) - ext(
          prod_r[j][19]
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sums
  // ---------------------------------------------------------------------------
  localparam int HEAD = 4;

  beat_t [SUMS-1:0] beat_sum;
  logic [HEAD+TREE_LAT-1:0] valid_r;

  for (genvar k = 0; k < SUMS; k++) begin : g_tree
    gsv_adder_tree #(
        .N    (IN_N),
        .IN_W (TERM_W),
        .OUT_W(BEAT_W)
    ) u_tree (
        .i_clk(i_clk),
        .i_in (term_r[k]),
        .o_sum(beat_sum[k])
    );
  end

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
  // Valid pipe from the window sum to the CORDIC input
  // ---------------------------------------------------------------------------
  localparam int TAIL = 9;
  /* verilator lint_off UNUSEDPARAM */  // read by the caller
  localparam int DET_LATENCY = HEAD + TREE_LAT + 1 + TAIL;
  /* verilator lint_on UNUSEDPARAM */

  logic [ TAIL-1:0] tail_r;
  logic             cordic_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // magnitude is not needed
  logic [DET_W-1:0] cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tail_r <= '0;
    else tail_r <= {tail_r[TAIL-2:0], acc_valid_r};
  end

  gsv_cordic #(
      .IN_W   (DET_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (DET_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tail_r[TAIL-1]),
      .i_re   (det_n_re_r),
      .i_im   (det_n_im_r),
      .o_valid(cordic_valid),
      .o_angle(o_angle),
      .o_mag  (cordic_mag)
  );

  assign o_valid = cordic_valid;

  assign o_det_re    = det_n_re_r;
  assign o_det_im    = det_n_im_r;
  assign o_trace_re  = DET_W'(trace_r[TRACE_DEPTH-1].re);
  assign o_trace_im  = DET_W'(trace_r[TRACE_DEPTH-1].im);
  assign o_det_valid = tail_r[TAIL-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tree_latency :
  assert property (@(posedge i_clk) g_tree[0].u_tree.LATENCY == TREE_LAT);
  a_norm_width :
  assert property (@(posedge i_clk) ACC_W <= NORM_IN_W);
  a_parity_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_parity));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_count >= CNT_W'(2 * P - 1) && i_count <= CNT_W'(2 * P + 1)));

endmodule
