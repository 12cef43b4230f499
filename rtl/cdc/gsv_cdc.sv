// =============================================================================
// gsv_cdc.sv : overlap-save chromatic dispersion compensator
// =============================================================================

module gsv_cdc
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P = 128
) (
    input  logic                          i_clk,
    input  logic                          i_hard_rst_n,
    input  logic                          i_rst_n,
    input  sb_t                           i_sb,
    input  smp_t        [        2*P-1:0] i_x,
    input  smp_t        [        2*P-1:0] i_y,
    input  param_bank_t                   i_bank,
    input  cdc_ctrl_t                     i_ctrl,
    output cdc_status_t                   o_status,
    input  logic        [SCAN_ADDR_W-1:0] i_scan_raddr,
    output logic        [     SCAN_W-1:0] o_scan_rdata,
    output sb_t                           o_sb,
    output smp_t        [        2*P-1:0] o_x,
    output smp_t        [        2*P-1:0] o_y
);

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int ROW_W = $clog2(FFT_T);
  localparam int FFT_LATENCY = fft_latency(P);
  localparam int FRAMER_LATENCY = 2;
  localparam int FILTER_LATENCY = 1 + MUL_LATENCY;
  localparam int DEFRAMER_LATENCY = 4;
  localparam int LATENCY = FFT_T / 2 + FRAMER_LATENCY + FFT_LATENCY + FILTER_LATENCY
                         + FFT_LATENCY + FFT_T / 2 + DEFRAMER_LATENCY;

  // Block tag beside the forward transforms
  localparam int BLOCK_TAG_W = 4;
  localparam int TAG_SET = 0;
  localparam int TAG_PRIMED = 1;
  localparam int TAG_SCAN = 2;
  localparam int TAG_READY = 3;

  // ---------------------------------------------------------------------------
  // Framer
  // ---------------------------------------------------------------------------
  logic              in_primed;
  logic              in_scan;
  logic              in_ready;
  logic  [      1:0] bank_ready;
  logic              window_start;
  logic              window_set;
  logic              window_primed;
  logic              window_scan;
  logic              window_ready;
  cplx_t [FFT_W-1:0] window_x;
  cplx_t [FFT_W-1:0] window_y;

  gsv_cdc_framer #(
      .P(P)
  ) u_framer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sb        (i_sb),
      .i_x         (i_x),
      .i_y         (i_y),
      .i_scan_en   (i_ctrl.scan_en),
      .i_bank_ready(bank_ready),
      .o_in_primed (in_primed),
      .o_in_scan   (in_scan),
      .o_in_ready  (in_ready),
      .o_start     (window_start),
      .o_set       (window_set),
      .o_primed    (window_primed),
      .o_scan      (window_scan),
      .o_ready     (window_ready),
      .o_x         (window_x),
      .o_y         (window_y)
  );

  // ---------------------------------------------------------------------------
  // Forward transforms
  // ---------------------------------------------------------------------------
  logic                    spectrum_start;
  logic  [BLOCK_TAG_W-1:0] spectrum_tag;
  logic                    spectrum_start_y;
  logic  [BLOCK_TAG_W-1:0] spectrum_tag_y;
  cplx_t [      FFT_W-1:0] spectrum_x;
  cplx_t [      FFT_W-1:0] spectrum_y;

  gsv_cdc_fft #(
      .P      (P),
      .INVERSE(1'b0),
      .TAG_W  (BLOCK_TAG_W)
  ) u_forward_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(window_start),
      .i_tag  ({window_ready, window_scan, window_primed, window_set}),
      .i_data (window_x),
      .o_start(spectrum_start),
      .o_tag  (spectrum_tag),
      .o_data (spectrum_x)
  );

  gsv_cdc_fft #(
      .P      (P),
      .INVERSE(1'b0),
      .TAG_W  (BLOCK_TAG_W)
  ) u_forward_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(window_start),
      .i_tag  ({window_ready, window_scan, window_primed, window_set}),
      .i_data (window_y),
      .o_start(spectrum_start_y),
      .o_tag  (spectrum_tag_y),
      .o_data (spectrum_y)
  );

  // ---------------------------------------------------------------------------
  // Coefficients, read by the set of the block
  // ---------------------------------------------------------------------------
  logic  [ROW_W-1:0] coef_row_r;
  logic              coef_run_r;
  logic  [ROW_W-1:0] coef_row;
  logic              coef_set_r;
  logic              coef_live_r;
  logic              coef_set;
  logic              coef_live;
  cplx_t [FFT_W-1:0] coef;

  assign coef_row = spectrum_start ? '0 : coef_row_r;
  assign coef_set = spectrum_start ? spectrum_tag[TAG_SET] : coef_set_r;
  assign coef_live = spectrum_start ? (spectrum_tag[TAG_PRIMED] && spectrum_tag[TAG_READY])
                                     : coef_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_row_r  <= '0;
      coef_run_r  <= 1'b0;
      coef_set_r  <= 1'b0;
      coef_live_r <= 1'b0;
    end else begin
      coef_row_r  <= coef_row + 1'b1;
      coef_set_r  <= coef_set;
      coef_live_r <= coef_live;
      if (spectrum_start) coef_run_r <= 1'b1;
    end
  end

  gsv_cdc_coef #(
      .P(P)
  ) u_coef (
      .i_clk       (i_clk),
      .i_hard_rst_n(i_hard_rst_n),
      .i_rst_n     (i_rst_n),
      .i_gen_start (i_ctrl.gen_start),
      .i_gen_bank  (i_ctrl.gen_bank),
      .i_gen_disp  (i_ctrl.gen_disp),
      .i_gen_scale (i_ctrl.gen_scale),
      .o_gen_busy  (o_status.gen_busy),
      .o_gen_done  (o_status.gen_done),
      .o_bank_ready(bank_ready),
      .i_read_en   (coef_run_r || spectrum_start),
      .i_read_live (coef_live),
      .i_read_bank (coef_set),
      .i_read_row  (coef_row),
      .o_coef      (coef)
  );

  // ---------------------------------------------------------------------------
  // Coefficient multiply
  // ---------------------------------------------------------------------------
  cplx_t [FFT_W-1:0] aligned_x_r;
  cplx_t [FFT_W-1:0] aligned_y_r;
  cplx_t [FFT_W-1:0] filtered_x;
  cplx_t [FFT_W-1:0] filtered_y;
  logic [FILTER_LATENCY-1:0] filter_start_r;

  always_ff @(posedge i_clk) begin
    aligned_x_r <= spectrum_x;
    aligned_y_r <= spectrum_y;
  end

  for (genvar l = 0; l < FFT_W; l++) begin : g_filter
    gsv_cdc_cmul u_mul_x (
        .i_clk    (i_clk),
        .i_data   (aligned_x_r[l]),
        .i_coef_re(coef[l].re),
        .i_coef_im(coef[l].im),
        .o_data   (filtered_x[l])
    );

    gsv_cdc_cmul u_mul_y (
        .i_clk    (i_clk),
        .i_data   (aligned_y_r[l]),
        .i_coef_re(coef[l].re),
        .i_coef_im(coef[l].im),
        .o_data   (filtered_y[l])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) filter_start_r <= '0;
    else filter_start_r <= {filter_start_r[FILTER_LATENCY-2:0], spectrum_start};
  end

  // ---------------------------------------------------------------------------
  // Scan products and metric
  // ---------------------------------------------------------------------------
  logic                   scan_select;
  logic  [SCAN_TAG_W-1:0] scan_tag;
  cplx_t [     FFT_W-1:0] product_x;
  cplx_t [     FFT_W-1:0] product_y;
  logic                   time_start;
  logic                   time_start_y;
  logic  [SCAN_TAG_W-1:0] time_tag;
  cplx_t [     FFT_W-1:0] time_x;
  cplx_t [     FFT_W-1:0] time_y;

  gsv_cdc_scan #(
      .P(P)
  ) u_scan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_scan_blocks(i_ctrl.scan_blocks),
      .i_start      (spectrum_start),
      .i_scan       (spectrum_tag[TAG_SCAN]),
      .i_primed     (spectrum_tag[TAG_PRIMED]),
      .i_x          (aligned_x_r),
      .i_y          (aligned_y_r),
      .o_select     (scan_select),
      .o_tag        (scan_tag),
      .o_x          (product_x),
      .o_y          (product_y),
      .i_time_start (time_start),
      .i_time_tag   (time_tag),
      .i_time_x     (time_x),
      .i_time_y     (time_y),
      .o_done       (o_status.scan_done),
      .o_peak       (o_status.scan_peak),
      .o_peak_metric(o_status.scan_peak_metric),
      .i_raddr      (i_scan_raddr),
      .o_rdata      (o_scan_rdata)
  );

  // ---------------------------------------------------------------------------
  // Inverse transforms, filtered spectrum or scan products
  // ---------------------------------------------------------------------------
  logic                    inverse_start;
  cplx_t [      FFT_W-1:0] inverse_in_x;
  cplx_t [      FFT_W-1:0] inverse_in_y;
  /* verilator lint_off UNUSEDSIGNAL */  // both polarizations carry the same tags
  logic  [ SCAN_TAG_W-1:0] time_tag_y;
  logic  [BLOCK_TAG_W-1:0] spectrum_tag_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign inverse_start       = filter_start_r[FILTER_LATENCY-1];
  assign inverse_in_x        = scan_select ? product_x : filtered_x;
  assign inverse_in_y        = scan_select ? product_y : filtered_y;
  assign spectrum_tag_unused = spectrum_tag_y;

  gsv_cdc_fft #(
      .P      (P),
      .INVERSE(1'b1),
      .TAG_W  (SCAN_TAG_W)
  ) u_inverse_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(inverse_start),
      .i_tag  (scan_tag),
      .i_data (inverse_in_x),
      .o_start(time_start),
      .o_tag  (time_tag),
      .o_data (time_x)
  );

  gsv_cdc_fft #(
      .P      (P),
      .INVERSE(1'b1),
      .TAG_W  (SCAN_TAG_W)
  ) u_inverse_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(inverse_start),
      .i_tag  (scan_tag),
      .i_data (inverse_in_y),
      .o_start(time_start_y),
      .o_tag  (time_tag_y),
      .o_data (time_y)
  );

  // ---------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------
  gsv_cdc_deframer #(
      .P(P)
  ) u_deframer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(time_start),
      .i_x    (time_x),
      .i_y    (time_y),
      .o_x    (o_x),
      .o_y    (o_y)
  );

  // ---------------------------------------------------------------------------
  // Sideband, delayed by the unit latency with the block
  // ---------------------------------------------------------------------------
  sb_t               sb_in;
  sb_t [LATENCY-1:0] sb_r;

  always_comb begin
    sb_in       = i_sb;
    sb_in.valid = i_sb.valid && in_primed && in_ready && !in_scan;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sb_r <= '0;
    else sb_r <= {sb_r[LATENCY-2:0], sb_in};
  end

  assign o_sb = sb_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Parameter banks unused, the controls carry dispersion and scale
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // the generator takes its values from i_ctrl
  param_bank_t bank_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_unused = i_bank;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_polarizations_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (spectrum_start == spectrum_start_y) && (time_start == time_start_y));
  a_sideband_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));
  a_output_block_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sb.blk_start && o_sb.valid |-> !$isunknown(
      {o_x, o_y}
  ));

endmodule
