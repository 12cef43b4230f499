// =============================================================================
// gsv_carrier_rotate.sv : pipelined rotation of symbols by one phase
// =============================================================================

module gsv_carrier_rotate
  import gsv_carrier_pkg::SINCOS_LAT;
  import gsv_carrier_pkg::ROTATE_LAT;
  import gsv_carrier_rom_pkg::*;
#(
    parameter int NUM     = 1,
    parameter int IN_W    = 12,
    parameter int OUT_W   = 12,
    parameter int PHASE_W = 16,
    parameter bit INVERSE = 1'b0
) (
    input  logic                                 i_clk,
    input  logic        [PHASE_W-1:0]            i_phase,
    input  logic signed [    NUM-1:0][ IN_W-1:0] i_re,
    input  logic signed [    NUM-1:0][ IN_W-1:0] i_im,
    output logic signed [    NUM-1:0][OUT_W-1:0] o_re,
    output logic signed [    NUM-1:0][OUT_W-1:0] o_im
);

  // INVERSE = 0 multiplies by exp(-j 2 pi phase), INVERSE = 1 by exp(+j 2 pi phase)
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = ROTATE_LAT;
  /* verilator lint_on UNUSEDPARAM */
  localparam int COEF_W = 14;
  localparam int PROD_W = IN_W + COEF_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int FRAC = ROM_SCALE;

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  logic signed [COEF_W-1:0] cos_nxt;
  logic signed [COEF_W-1:0] sin_nxt;
  logic signed [COEF_W-1:0] cos_r;
  logic signed [COEF_W-1:0] sin_r;
  logic signed [NUM-1:0][IN_W-1:0] re_table;
  logic signed [NUM-1:0][IN_W-1:0] im_table;
  logic signed [NUM-1:0][IN_W-1:0] re_r;
  logic signed [NUM-1:0][IN_W-1:0] im_r;

  gsv_carrier_sincos #(
      .PHASE_W(PHASE_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_phase(i_phase),
      .o_cos  (cos_nxt),
      .o_sin  (sin_nxt)
  );

  gsv_carrier_delay #(
      .W(2 * NUM * IN_W),
      .N(SINCOS_LAT)
  ) u_delay_sym (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_data ({i_re, i_im}),
      .o_data ({re_table, im_table})
  );

  always_ff @(posedge i_clk) begin
    cos_r <= cos_nxt;
    sin_r <= sin_nxt;
    re_r  <= re_table;
    im_r  <= im_table;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [NUM-1:0][PROD_W-1:0] re_cos_r;
  logic signed [NUM-1:0][PROD_W-1:0] im_sin_r;
  logic signed [NUM-1:0][PROD_W-1:0] im_cos_r;
  logic signed [NUM-1:0][PROD_W-1:0] re_sin_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM; n++) begin
      re_cos_r[n] <= $signed(re_r[n]) * cos_r;
      im_sin_r[n] <= $signed(im_r[n]) * sin_r;
      im_cos_r[n] <= $signed(im_r[n]) * cos_r;
      re_sin_r[n] <= $signed(re_r[n]) * sin_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  logic signed [NUM-1:0][SUM_W-1:0] sum_re_r;
  logic signed [NUM-1:0][SUM_W-1:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM; n++) begin
      if (INVERSE) begin
        sum_re_r[n] <= SUM_W'($signed(re_cos_r[n])) - SUM_W'($signed(im_sin_r[n]));
        sum_im_r[n] <= SUM_W'($signed(im_cos_r[n])) + SUM_W'($signed(re_sin_r[n]));
      end else begin
        sum_re_r[n] <= SUM_W'($signed(re_cos_r[n])) + SUM_W'($signed(im_sin_r[n]));
        sum_im_r[n] <= SUM_W'($signed(im_cos_r[n])) - SUM_W'($signed(re_sin_r[n]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  function automatic logic signed [OUT_W-1:0] round_sat(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    logic signed [SUM_W-1:0] top;
    rounded = value + SUM_W'(1 << (FRAC - 1));
    top     = rounded >>> FRAC;
    if (top > SUM_W'((1 << (OUT_W - 1)) - 1)) return OUT_W'((1 << (OUT_W - 1)) - 1);
    if (top < -SUM_W'(1 << (OUT_W - 1))) return OUT_W'(-(1 << (OUT_W - 1)));
    return top[OUT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM; n++) begin
      o_re[n] <= round_sat(sum_re_r[n]);
      o_im[n] <= round_sat(sum_im_r[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The table register starts from any value, so its first cycles are skipped.
  a_coefficient_range :
  assert property (@(posedge i_clk) ##SINCOS_LAT !$isunknown(
      cos_nxt
  ) |=> cos_r <= 14'sd4096 && cos_r >= -14'sd4096 && sin_r <= 14'sd4096 && sin_r >= -14'sd4096);

endmodule
