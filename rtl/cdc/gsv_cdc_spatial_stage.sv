// =============================================================================
// gsv_cdc_spatial_stage.sv : one butterfly stage of the spatial transform
// =============================================================================

module gsv_cdc_spatial_stage
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES   = 64,
    parameter int SPAN    = 32,
    parameter bit INVERSE = 1'b0,
    parameter bit SCALE   = 1'b0
) (
    input  logic              i_clk,
    input  cplx_t [LANES-1:0] i_data,
    output cplx_t [LANES-1:0] o_data
);

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------
  // At span 2 the only twiddle is -j (+j inverse). It is taken by swapping the
  // operands of the difference, so the stage needs no multiply.
  localparam bit QUARTER = SPAN == 2;

  cplx_t [LANES-1:0] butterfly_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < LANES; g += 2 * SPAN) begin
      for (int i = 0; i < SPAN; i++) begin
        logic signed [DATA_W+1:0] sum_re;
        logic signed [DATA_W+1:0] sum_im;
        logic signed [DATA_W+1:0] diff_re;
        logic signed [DATA_W+1:0] diff_im;
        cplx_t upper;
        cplx_t lower;
        upper  = i_data[g+i];
        lower  = i_data[g+i+SPAN];
        sum_re = (DATA_W + 2)'(upper.re) + (DATA_W + 2)'(lower.re);
        sum_im = (DATA_W + 2)'(upper.im) + (DATA_W + 2)'(lower.im);
        if (QUARTER && (i == 1) && !INVERSE) begin
          diff_re = (DATA_W + 2)'(upper.im) - (DATA_W + 2)'(lower.im);
          diff_im = (DATA_W + 2)'(lower.re) - (DATA_W + 2)'(upper.re);
        end else if (QUARTER && (i == 1)) begin
          diff_re = (DATA_W + 2)'(lower.im) - (DATA_W + 2)'(upper.im);
          diff_im = (DATA_W + 2)'(upper.re) - (DATA_W + 2)'(lower.re);
        end else begin
          diff_re = (DATA_W + 2)'(upper.re) - (DATA_W + 2)'(lower.re);
          diff_im = (DATA_W + 2)'(upper.im) - (DATA_W + 2)'(lower.im);
        end
        if (SCALE) begin
          sum_re  = halve(sum_re);
          sum_im  = halve(sum_im);
          diff_re = halve(diff_re);
          diff_im = halve(diff_im);
        end
        butterfly_r[g+i].re      <= saturate(sum_re);
        butterfly_r[g+i].im      <= saturate(sum_im);
        butterfly_r[g+i+SPAN].re <= saturate(diff_re);
        butterfly_r[g+i+SPAN].im <= saturate(diff_im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddles on the difference outputs
  // ---------------------------------------------------------------------------
  if (SPAN > 2) begin : g_twiddle
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int POSITION = l % (2 * SPAN);
      if (POSITION >= SPAN + 1) begin : g_multiply
        localparam int EXPONENT = (POSITION - SPAN) * (gsv_pkg::NFFT / (2 * SPAN));
        localparam int INDEX = (INVERSE ? (gsv_pkg::NFFT - EXPONENT) : EXPONENT) % gsv_pkg::NFFT;
        localparam cplx_t FACTOR = twiddle_of(
            quadrant_of(
                INDEX
            ),
            gsv_cdc_sine_pkg::SINE[near_offset(
                INDEX
            )],
            gsv_cdc_sine_pkg::SINE[far_offset(
                INDEX)]
        );
        gsv_cdc_cmul u_cmul (
            .i_clk    (i_clk),
            .i_data   (butterfly_r[l]),
            .i_coef_re(FACTOR.re),
            .i_coef_im(FACTOR.im),
            .o_data   (o_data[l])
        );
      end else begin : g_pass
        cplx_t [MUL_LATENCY-1:0] pass_r;
        always_ff @(posedge i_clk) begin
          pass_r[0] <= butterfly_r[l];
          pass_r[1] <= pass_r[0];
        end
        assign o_data[l] = pass_r[MUL_LATENCY-1];
      end
    end
  end else begin : g_last
    assign o_data = butterfly_r;
  end

endmodule
