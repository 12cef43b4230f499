// =============================================================================
// gsv_mon_blind.sv : decision-directed noise power before frame lock
// =============================================================================

module gsv_mon_blind
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int TERMS = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  sym_t [          TERMS-1:0] i_sym,
    input  logic [       RADIUS_W-1:0] i_radius_in,
    input  logic [       RADIUS_W-1:0] i_radius_out,
    input  logic                       i_qpsk,
    output logic                       o_valid,
    output logic [MON_BLIND_SUM_W-1:0] o_sum
);

  localparam int MAG_W = SYM_W;
  localparam int ERR_W = SYM_W + 2;
  localparam int SQ_W = 2 * ERR_W;
  localparam int DIST_W = SQ_W + 1;
  localparam int DROP = 6;
  localparam int TERM_W = DIST_W - DROP;
  localparam int SUM_W = MON_BLIND_SUM_W;
  localparam logic [15:0] INV_SQRT2 = 16'd46341;  // 2^16 / sqrt(2)
  localparam int TREE_LEVELS = $clog2(TERMS);
  localparam int LATENCY = 6 + TREE_LEVELS;

  // ---------------------------------------------------------------------------
  // Stage 1, magnitudes and inner-ring coordinate
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][1:0][MAG_W-1:0] mag_r;
  logic [RADIUS_W-1:0] radius_out_r;
  logic [RADIUS_W+15:0] inner_prod_r;
  logic qpsk_r;

  function automatic logic [MAG_W-1:0] magnitude(logic signed [SYM_W-1:0] value);
    return value[SYM_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      mag_r[n][0] <= magnitude(i_sym[n].re);
      mag_r[n][1] <= magnitude(i_sym[n].im);
    end
    radius_out_r <= i_radius_out;
    inner_prod_r <= i_radius_in * INV_SQRT2;
    qpsk_r       <= i_qpsk;
  end

  // ---------------------------------------------------------------------------
  // Stage 2, larger and smaller component, rounded inner coordinate
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][1:0][MAG_W-1:0] mag_d1_r;
  logic [TERMS-1:0][MAG_W-1:0] high_r;
  logic [TERMS-1:0][MAG_W-1:0] low_r;
  logic [RADIUS_W-1:0] radius_out_d1_r;
  logic [RADIUS_W-1:0] inner_r;
  logic qpsk_d1_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      if (mag_r[n][0] >= mag_r[n][1]) begin
        high_r[n] <= mag_r[n][0];
        low_r[n]  <= mag_r[n][1];
      end else begin
        high_r[n] <= mag_r[n][1];
        low_r[n]  <= mag_r[n][0];
      end
    end
    mag_d1_r        <= mag_r;
    radius_out_d1_r <= radius_out_r;
    inner_r         <= RADIUS_W'((inner_prod_r + (RADIUS_W + 16)'(32768)) >> 16);
    qpsk_d1_r       <= qpsk_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 3, errors to the nearest outer and inner point
  // ---------------------------------------------------------------------------
  logic signed [TERMS-1:0][ERR_W-1:0] outer_re_r;
  logic signed [TERMS-1:0][ERR_W-1:0] outer_im_r;
  logic signed [TERMS-1:0][ERR_W-1:0] inner_re_r;
  logic signed [TERMS-1:0][ERR_W-1:0] inner_im_r;
  logic qpsk_d2_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      outer_re_r[n] <= ERR_W'(high_r[n]) - ERR_W'(radius_out_d1_r);
      outer_im_r[n] <= ERR_W'(low_r[n]);
      inner_re_r[n] <= ERR_W'(mag_d1_r[n][0]) - ERR_W'(inner_r);
      inner_im_r[n] <= ERR_W'(mag_d1_r[n][1]) - ERR_W'(inner_r);
    end
    qpsk_d2_r <= qpsk_d1_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 4, squares
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][3:0][SQ_W-1:0] square_r;
  logic qpsk_d3_r;

  function automatic logic [SQ_W-1:0] square(logic signed [ERR_W-1:0] value);
    logic signed [SQ_W-1:0] wide;
    wide = SQ_W'(value);
    return wide * wide;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      square_r[n][0] <= square(outer_re_r[n]);
      square_r[n][1] <= square(outer_im_r[n]);
      square_r[n][2] <= square(inner_re_r[n]);
      square_r[n][3] <= square(inner_im_r[n]);
    end
    qpsk_d3_r <= qpsk_d2_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 5, squared distances
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][DIST_W-1:0] outer_dist_r;
  logic [TERMS-1:0][DIST_W-1:0] inner_dist_r;
  logic qpsk_d4_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      outer_dist_r[n] <= DIST_W'(square_r[n][0]) + DIST_W'(square_r[n][1]);
      inner_dist_r[n] <= DIST_W'(square_r[n][2]) + DIST_W'(square_r[n][3]);
    end
    qpsk_d4_r <= qpsk_d3_r;
  end

  // ---------------------------------------------------------------------------
  // Stage 6, nearest point, scaled down by 64
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][TERM_W-1:0] term_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < TERMS; n++) begin
      if (qpsk_d4_r || outer_dist_r[n] <= inner_dist_r[n])
        term_r[n] <= outer_dist_r[n][DIST_W-1:DROP];
      else term_r[n] <= inner_dist_r[n][DIST_W-1:DROP];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 7 on, sum of the terms, one add per level
  // ---------------------------------------------------------------------------
  logic [TERMS-1:0][TERM_W:0] leaf;

  always_comb begin
    for (int n = 0; n < TERMS; n++) leaf[n] = {1'b0, term_r[n]};
  end

  gsv_adder_tree #(
      .N    (TERMS),
      .IN_W (TERM_W + 1),
      .OUT_W(SUM_W)
  ) u_tree (
      .i_clk(i_clk),
      .i_in (leaf),
      .o_sum(o_sum)
  );

  // ---------------------------------------------------------------------------
  // Valid, aligned with the sum
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_sum));
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  if (TERM_W + TREE_LEVELS > MON_BLIND_SUM_W) begin : g_sum_width
    $error("the beat sum must fit MON_BLIND_SUM_W");
  end

endmodule
