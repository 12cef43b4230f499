// =============================================================================
// gsv_fs_front.sv : header correlators and soft distances of both outputs
// =============================================================================

module gsv_fs_front
  import gsv_pkg::*;
  import gsv_back_pkg::*;
  import gsv_fs_tables_pkg::*;
#(
    parameter int P          = 16,
    parameter int SOFT_W     = 5,
    parameter int SOFT_SHIFT = 5
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  sb_t                                            i_sb,
    input  logic [$clog2(P + 2)-1:0]                       i_count,
    input  sym_t [              P:0]                       i_x,
    input  sym_t [              P:0]                       i_y,
    input  logic [              6:0]                       i_thresh,
    output logic [              1:0][1:0][P:0]             o_peak,
    output logic [              1:0][1:0][P:0][       1:0] o_peak_quadrant,
    output logic [              1:0][P:0][1:0]             o_decision,
    output logic [              1:0][P:0][1:0][SOFT_W-1:0] o_distance,
    output sb_t                                            o_sb,
    output logic [$clog2(P + 2)-1:0]                       o_count
);

  localparam int COUNT_W = $clog2(P + 2);
  localparam int LATENCY = $clog2(HDR_LEN) + 2;

  // ---------------------------------------------------------------------------
  // Correlators
  // ---------------------------------------------------------------------------
  gsv_fs_corr #(
      .P(P)
  ) u_corr_x (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_sb.valid),
      .i_count   (i_count),
      .i_sym     (i_x),
      .i_thresh  (i_thresh),
      .o_peak    (o_peak[0]),
      .o_quadrant(o_peak_quadrant[0]),
      .o_decision(o_decision[0])
  );

  gsv_fs_corr #(
      .P(P)
  ) u_corr_y (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_sb.valid),
      .i_count   (i_count),
      .i_sym     (i_y),
      .i_thresh  (i_thresh),
      .o_peak    (o_peak[1]),
      .o_quadrant(o_peak_quadrant[1]),
      .o_decision(o_decision[1])
  );

  // ---------------------------------------------------------------------------
  // Boundary distances
  // ---------------------------------------------------------------------------
  gsv_fs_soft #(
      .P     (P),
      .SOFT_W(SOFT_W),
      .SHIFT (SOFT_SHIFT)
  ) u_soft_x (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sym     (i_x),
      .i_decision(o_decision[0]),
      .o_distance(o_distance[0])
  );

  gsv_fs_soft #(
      .P     (P),
      .SOFT_W(SOFT_W),
      .SHIFT (SOFT_SHIFT)
  ) u_soft_y (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sym     (i_y),
      .i_decision(o_decision[1]),
      .o_distance(o_distance[1])
  );

  // ---------------------------------------------------------------------------
  // Sideband to the correlator output
  // ---------------------------------------------------------------------------
  sb_t                sb_d   [LATENCY];
  logic [COUNT_W-1:0] count_d[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LATENCY; k++) sb_d[k] <= '0;
    end else begin
      sb_d[0] <= i_sb;
      for (int k = 1; k < LATENCY; k++) sb_d[k] <= sb_d[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    count_d[0] <= i_count;
    for (int k = 1; k < LATENCY; k++) count_d[k] <= count_d[k-1];
  end

  assign o_sb    = sb_d[LATENCY-1];
  assign o_count = count_d[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_corr_latency :
  assert property (@(posedge i_clk) u_corr_x.TREE_LATENCY + 2 == LATENCY);
  a_peak_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_peak != '0) |-> o_sb.valid);
  for (genvar e = 0; e <= P; e++) begin : g_check
    a_peak_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_peak[0][0][e] || o_peak[0][1][e] || o_peak[1][0][e] || o_peak[1][1][e]) |->
        COUNT_W'(e) < o_count);
  end

endmodule
