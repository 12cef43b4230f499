// =============================================================================
// gsv_fs_corr.sv : header correlator of one output
// =============================================================================

module gsv_fs_corr
  import gsv_pkg::*;
  import gsv_fs_tables_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic [$clog2(P + 2)-1:0]           i_count,
    input  sym_t [              P:0]           i_sym,
    input  logic [              6:0]           i_thresh,
    output logic [              1:0][P:0]      o_peak,
    output logic [              1:0][P:0][1:0] o_quadrant,
    output logic [              P:0][1:0]      o_decision
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int HIST = HDR_LEN - 1;
  localparam int SUM_W = 8;
  localparam int TREE_LATENCY = $clog2(HDR_LEN);

  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Hard QPSK decisions and window
  // ---------------------------------------------------------------------------
  logic [     SLOTS-1:0][1:0] decision;
  logic [HIST+SLOTS-1:0][1:0] window;
  logic [HIST+SLOTS-1:0][1:0] window_r;
  logic                       valid_r;
  logic [   COUNT_W-1:0]      count_r;
  logic [           6:0]      thresh_r;

  function automatic logic [1:0] qpsk_decision(sym_t z);
    logic [SYM_W-1:0] mag_re;
    logic [SYM_W-1:0] mag_im;
    mag_re = z.re[SYM_W-1] ? SYM_W'(-z.re) : z.re;
    mag_im = z.im[SYM_W-1] ? SYM_W'(-z.im) : z.im;
    if (mag_re >= mag_im) return z.re[SYM_W-1] ? 2'd2 : 2'd0;
    else return z.im[SYM_W-1] ? 2'd3 : 2'd1;
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) decision[s] = qpsk_decision(i_sym[s]);
  end

  gsv_slot_window #(
      .P(P),
      .H(HIST),
      .W(2)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_count (i_count),
      .i_data  (decision),
      .o_window(window)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    window_r <= window;
    count_r  <= i_count;
    thresh_r <= i_thresh;
  end

  // ---------------------------------------------------------------------------
  // Correlation trees, one per header and end slot
  // ---------------------------------------------------------------------------
  // Each term is i^(d - h), so a header rotated by q sums to 64 i^q.
  sum_t [1:0][SLOTS-1:0] sum_re;
  sum_t [1:0][SLOTS-1:0] sum_im;

  for (genvar h = 0; h < 2; h++) begin : g_header
    for (genvar e = 0; e < SLOTS; e++) begin : g_end
      logic [HDR_LEN-1:0][1:0] term_re;
      logic [HDR_LEN-1:0][1:0] term_im;

      always_comb begin
        for (int k = 0; k < HDR_LEN; k++) begin
          case (window_r[e+k] - ((h == 0) ? HEADER_X[k] : HEADER_Y[k]))
            2'd0:    {term_re[k], term_im[k]} = {2'b01, 2'b00};
            2'd1:    {term_re[k], term_im[k]} = {2'b00, 2'b01};
            2'd2:    {term_re[k], term_im[k]} = {2'b11, 2'b00};
            default: {term_re[k], term_im[k]} = {2'b00, 2'b11};
          endcase
        end
      end

      gsv_adder_tree #(
          .N    (HDR_LEN),
          .IN_W (2),
          .OUT_W(SUM_W)
      ) u_tree_re (
          .i_clk(i_clk),
          .i_in (term_re),
          .o_sum(sum_re[h][e])
      );

      gsv_adder_tree #(
          .N    (HDR_LEN),
          .IN_W (2),
          .OUT_W(SUM_W)
      ) u_tree_im (
          .i_clk(i_clk),
          .i_in (term_im),
          .o_sum(sum_im[h][e])
      );
    end
  end

  logic [COUNT_W-1:0] count_d [TREE_LATENCY];
  logic               valid_d [TREE_LATENCY];
  logic [        6:0] thresh_d[TREE_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TREE_LATENCY; k++) valid_d[k] <= 1'b0;
    end else begin
      valid_d[0] <= valid_r;
      for (int k = 1; k < TREE_LATENCY; k++) valid_d[k] <= valid_d[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    count_d[0]  <= count_r;
    thresh_d[0] <= thresh_r;
    for (int k = 1; k < TREE_LATENCY; k++) begin
      count_d[k]  <= count_d[k-1];
      thresh_d[k] <= thresh_d[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Peaks
  // ---------------------------------------------------------------------------
  logic [1:0][SLOTS-1:0]      peak_r;
  logic [1:0][SLOTS-1:0][1:0] quadrant_r;

  logic [1:0][SLOTS-1:0]      peak;
  logic [1:0][SLOTS-1:0][1:0] quadrant;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int e = 0; e < SLOTS; e++) begin
        logic [SUM_W-1:0] mag_re;
        logic [SUM_W-1:0] mag_im;
        logic [SUM_W-1:0] mag;
        mag_re = sum_re[h][e][SUM_W-1] ? SUM_W'(-sum_re[h][e]) : sum_re[h][e];
        mag_im = sum_im[h][e][SUM_W-1] ? SUM_W'(-sum_im[h][e]) : sum_im[h][e];
        mag = (mag_re >= mag_im) ? mag_re : mag_im;
        peak[h][e] = valid_d[TREE_LATENCY-1] && (COUNT_W'(e) < count_d[TREE_LATENCY-1]) &&
                     (mag > SUM_W'(thresh_d[TREE_LATENCY-1]));
        if (mag_re >= mag_im) quadrant[h][e] = sum_re[h][e][SUM_W-1] ? 2'd2 : 2'd0;
        else quadrant[h][e] = sum_im[h][e][SUM_W-1] ? 2'd3 : 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) peak_r <= '0;
    else peak_r <= peak;
  end

  always_ff @(posedge i_clk) begin
    quadrant_r <= quadrant;
  end

  assign o_decision = decision;
  assign o_peak     = peak_r;
  assign o_quadrant = quadrant_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tree_latency :
  assert property (@(posedge i_clk) g_header[0].g_end[0].u_tree_re.LATENCY == TREE_LATENCY);
  a_window_latency :
  assert property (@(posedge i_clk) u_window.LATENCY == 0);

endmodule
