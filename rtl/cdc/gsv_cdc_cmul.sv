// =============================================================================
// gsv_cdc_cmul.sv : pipelined complex multiply with rounding
// =============================================================================

module gsv_cdc_cmul
  import gsv_cdc_fft_pkg::*;
#(
    parameter int SHIFT = COEF_FRAC
) (
    input  logic                     i_clk,
    input  cplx_t                    i_data,
    input  logic signed [COEF_W-1:0] i_coef_re,
    input  logic signed [COEF_W-1:0] i_coef_im,
    output cplx_t                    o_data
);

  localparam int PROD_W = DATA_W + COEF_W;
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) <<< (SHIFT - 1);

  // ---------------------------------------------------------------------------
  // Products, rounding constant folded into two of them
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;

  always_ff @(posedge i_clk) begin
    prod_rr_r <= i_data.re * i_coef_re + ROUND;
    prod_ii_r <= i_data.im * i_coef_im;
    prod_ri_r <= i_data.re * i_coef_im + ROUND;
    prod_ir_r <= i_data.im * i_coef_re;
  end

  // ---------------------------------------------------------------------------
  // Sums, shift and saturate
  // ---------------------------------------------------------------------------
  logic signed [PROD_W:0] sum_re;
  logic signed [PROD_W:0] sum_im;
  logic signed [PROD_W:0] shift_re;
  logic signed [PROD_W:0] shift_im;
  cplx_t                  data_r;

  assign sum_re   = (PROD_W + 1)'(prod_rr_r) - (PROD_W + 1)'(prod_ii_r);
  assign sum_im   = (PROD_W + 1)'(prod_ri_r) + (PROD_W + 1)'(prod_ir_r);
  assign shift_re = sum_re >>> SHIFT;
  assign shift_im = sum_im >>> SHIFT;

  localparam logic signed [PROD_W:0] DATA_MAX = (PROD_W + 1)'(2 ** (DATA_W - 1) - 1);
  localparam logic signed [PROD_W:0] DATA_MIN = -(PROD_W + 1)'(2 ** (DATA_W - 1));

  function automatic logic signed [DATA_W-1:0] clamp(input logic signed [PROD_W:0] value);
    if (value > DATA_MAX) return DATA_MAX[DATA_W-1:0];
    if (value < DATA_MIN) return DATA_MIN[DATA_W-1:0];
    return value[DATA_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    data_r.re <= clamp(shift_re);
    data_r.im <= clamp(shift_im);
  end

  assign o_data = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_shift_range :
  assert property (@(posedge i_clk) SHIFT > 0 && SHIFT < PROD_W);

endmodule
