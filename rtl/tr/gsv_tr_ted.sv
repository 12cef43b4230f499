// =============================================================================
// gsv_tr_ted.sv : polarization-diverse Gardner detector
// =============================================================================

module gsv_tr_ted
  import gsv_pkg::*;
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
  localparam int SUMS = 8;
  localparam int DIAG = 4;
  /* verilator lint_off UNUSEDPARAM */  // read by the caller
  localparam int WIN = (P >= 128) ? 1 : 128 / P;
  localparam int DET_LATENCY = 4 + TREE_LAT + 1 + 9;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [IN_N-1:0][2*DIF_W-1:0] lanes_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Sample run, centre samples, differences and signs
  // ---------------------------------------------------------------------------
  lanes_t cen_x;
  lanes_t cen_y;
  lanes_t dif_y;
  lanes_t sgn_x;
  lanes_t sgn_y;
  lanes_t sgn_dif_x;

  gsv_tr_ted_front #(
      .P    (P),
      .TED_W(TED_W)
  ) u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_count    (i_count),
      .i_parity   (i_parity),
      .i_x        (i_x),
      .i_y        (i_y),
      .o_cen_x    (cen_x),
      .o_cen_y    (cen_y),
      .o_dif_y    (dif_y),
      .o_sgn_x    (sgn_x),
      .o_sgn_y    (sgn_y),
      .o_sgn_dif_x(sgn_dif_x)
  );

  // ---------------------------------------------------------------------------
  // Matrix terms per sample
  // ---------------------------------------------------------------------------
  // sums: 0 Ixx, 1 Iyy, 2 Ixy re, 3 Ixy im, 4 Qxx, 5 Qyy, 6 Qxy re, 7 Qxy im
  // The masked factor of every product comes first. Qxx and Qyy carry a
  // factor of two, which is a shift of the registered term.
  lanes_t [DIAG-1:0]           diag_a;
  lanes_t [DIAG-1:0]           diag_b;
  term_t  [DIAG-1:0][IN_N-1:0] diag_term;
  term_t  [IN_N-1:0]           term      [SUMS];

  assign diag_a = {sgn_y, sgn_dif_x, sgn_y, sgn_x};
  assign diag_b = {dif_y, cen_x, cen_y, cen_x};

  for (genvar k = 0; k < DIAG; k++) begin : g_diag
    gsv_tr_ted_diag #(
        .LANES (IN_N),
        .IN_W  (DIF_W),
        .PROD_W(PROD_W),
        .TERM_W(TERM_W)
    ) u_diag (
        .i_clk (i_clk),
        .i_a   (diag_a[k]),
        .i_b   (diag_b[k]),
        .o_term(diag_term[k])
    );
  end

  gsv_tr_ted_cross #(
      .LANES (IN_N),
      .PAIRS (1),
      .IN_W  (DIF_W),
      .PROD_W(PROD_W),
      .TERM_W(TERM_W)
  ) u_cross_inphase (
      .i_clk(i_clk),
      .i_a  (sgn_x),
      .i_b  (cen_y),
      .o_re (term[2]),
      .o_im (term[3])
  );

  gsv_tr_ted_cross #(
      .LANES (IN_N),
      .PAIRS (2),
      .IN_W  (DIF_W),
      .PROD_W(PROD_W),
      .TERM_W(TERM_W)
  ) u_cross_quadrature (
      .i_clk(i_clk),
      .i_a  ({sgn_x, sgn_dif_x}),
      .i_b  ({dif_y, cen_y}),
      .o_re (term[6]),
      .o_im (term[7])
  );

  assign term[0] = diag_term[0];
  assign term[1] = diag_term[1];

  for (genvar j = 0; j < IN_N; j++) begin : g_double
    assign term[4][j] = diag_term[2][j] <<< 1;
    assign term[5][j] = diag_term[3][j] <<< 1;
  end

  // ---------------------------------------------------------------------------
  // Beat sums
  // ---------------------------------------------------------------------------
  beat_t [SUMS-1:0] beat_sum;

  for (genvar k = 0; k < SUMS; k++) begin : g_tree
    gsv_adder_tree #(
        .N    (IN_N),
        .IN_W (TERM_W),
        .OUT_W(BEAT_W)
    ) u_tree (
        .i_clk(i_clk),
        .i_in (term[k]),
        .o_sum(beat_sum[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Window, tone matrix and determinant
  // ---------------------------------------------------------------------------
  logic                    det_valid;
  logic signed [DET_W-1:0] det_re;
  logic signed [DET_W-1:0] det_im;

  gsv_tr_ted_det #(
      .P     (P),
      .BEAT_W(BEAT_W),
      .DET_W (DET_W)
  ) u_det (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_beat     (beat_sum),
      .i_gain     (i_gain),
      .o_det_re   (det_re),
      .o_det_im   (det_im),
      .o_trace_re (o_trace_re),
      .o_trace_im (o_trace_im),
      .o_det_valid(det_valid)
  );

  // ---------------------------------------------------------------------------
  // Angle of the determinant
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // magnitude is not needed
  logic [DET_W-1:0] cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  gsv_cordic #(
      .IN_W   (DET_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (DET_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(det_valid),
      .i_re   (det_re),
      .i_im   (det_im),
      .o_valid(o_valid),
      .o_angle(o_angle),
      .o_mag  (cordic_mag)
  );

  assign o_det_re    = det_re;
  assign o_det_im    = det_im;
  assign o_det_valid = det_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tree_latency :
  assert property (@(posedge i_clk) g_tree[0].u_tree.LATENCY == TREE_LAT);
  a_det_latency :
  assert property (@(posedge i_clk) u_det.LATENCY == DET_LATENCY && u_det.WIN == WIN);
  a_parity_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_parity));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_count >= CNT_W'(2 * P - 1) && i_count <= CNT_W'(2 * P + 1)));

endmodule
