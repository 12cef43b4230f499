// =============================================================================
// gsv_cdc_spatial.sv : parallel transform across the lanes of a cycle
// =============================================================================

module gsv_cdc_spatial
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES       = 64,
    parameter bit INVERSE     = 1'b0,
    parameter int FIRST_STAGE = 0      // stage number of the whole transform
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  cplx_t [LANES-1:0] i_data,
    output logic              o_start,
    output cplx_t [LANES-1:0] o_data
);

  localparam int STAGES = $clog2(LANES);
  localparam int LATENCY = spatial_latency(LANES);

  // ---------------------------------------------------------------------------
  // Decimation-in-frequency stages, span LANES/2 down to 1
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s <= STAGES; s++) begin : g_stage
    cplx_t [LANES-1:0] data;

    if (s == 0) begin : g_input
      assign data = i_data;
    end else begin : g_body
      localparam int SPAN = LANES >> s;
      localparam bit SCALE = ((FIRST_STAGE + s - 1) % 2) == 1;

      cplx_t [LANES-1:0] butterfly_r;

      // Butterflies
      always_ff @(posedge i_clk) begin
        for (int g = 0; g < LANES; g += 2 * SPAN) begin
          for (int i = 0; i < SPAN; i++) begin
            logic signed [DATA_W+1:0] sum_re;
            logic signed [DATA_W+1:0] sum_im;
            logic signed [DATA_W+1:0] diff_re;
            logic signed [DATA_W+1:0] diff_im;
            cplx_t upper;
            cplx_t lower;
            upper   = g_stage[s-1].data[g+i];
            lower   = g_stage[s-1].data[g+i+SPAN];
            sum_re  = (DATA_W + 2)'(upper.re) + (DATA_W + 2)'(lower.re);
            sum_im  = (DATA_W + 2)'(upper.im) + (DATA_W + 2)'(lower.im);
            diff_re = (DATA_W + 2)'(upper.re) - (DATA_W + 2)'(lower.re);
            diff_im = (DATA_W + 2)'(upper.im) - (DATA_W + 2)'(lower.im);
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

      // Twiddles on the difference outputs
      if (SPAN > 1) begin : g_twiddle
        for (genvar l = 0; l < LANES; l++) begin : g_lane
          localparam int POSITION = l % (2 * SPAN);
          if (POSITION >= SPAN + 1) begin : g_multiply
            localparam int EXPONENT = (POSITION - SPAN) * (gsv_pkg::NFFT / (2 * SPAN));
            localparam cplx_t FACTOR = twiddle(
                INDEX_W'(INVERSE ? (gsv_pkg::NFFT - EXPONENT) : EXPONENT)
            );
            gsv_cdc_cmul u_cmul (
                .i_clk    (i_clk),
                .i_data   (butterfly_r[l]),
                .i_coef_re(FACTOR.re),
                .i_coef_im(FACTOR.im),
                .o_data   (data[l])
            );
          end else begin : g_pass
            cplx_t [MUL_LATENCY-1:0] pass_r;
            always_ff @(posedge i_clk) begin
              pass_r[0] <= butterfly_r[l];
              pass_r[1] <= pass_r[0];
            end
            assign data[l] = pass_r[MUL_LATENCY-1];
          end
        end
      end else begin : g_last
        assign data = butterfly_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit-reversed lanes back to natural order
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_order
    assign o_data[l] = g_stage[STAGES].data[bit_reverse(l, STAGES)];
  end

  // ---------------------------------------------------------------------------
  // Start of the output block
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_r <= '0;
    else start_r <= {start_r[LATENCY-2:0], i_start};
  end

  assign o_start = start_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));

endmodule
