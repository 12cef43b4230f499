// =============================================================================
// gsv_cdc_sdf.sv : radix-2 single-delay-feedback stage, all lanes
// =============================================================================

module gsv_cdc_sdf
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES   = 64,
    parameter int POINTS  = 64,
    parameter int DELAY   = 32,
    parameter bit SCALE   = 1'b0,
    parameter bit USE_RAM = 1'b1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  cplx_t [LANES-1:0] i_data,
    output logic              o_start,
    output cplx_t [LANES-1:0] o_data
);

  localparam int LATENCY = DELAY + 1;
  localparam int COUNT_W = $clog2(POINTS);
  localparam int HALF_BIT = $clog2(DELAY);

  // ---------------------------------------------------------------------------
  // Group phase
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_r;
  logic               second_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else if (i_start) count_r <= COUNT_W'(1);
    else count_r <= count_r + 1'b1;
  end

  assign second_half = !i_start && count_r[HALF_BIT];

  // ---------------------------------------------------------------------------
  // Butterfly in the feedback loop
  // ---------------------------------------------------------------------------
  cplx_t [LANES-1:0] feedback;
  cplx_t [LANES-1:0] delay_in;
  cplx_t [LANES-1:0] out_nxt;
  cplx_t [LANES-1:0] out_r;

  gsv_cdc_delay #(
      .DELAY  (DELAY),
      .WIDTH  (LANES * 2 * DATA_W),
      .USE_RAM(USE_RAM)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (delay_in),
      .o_data (feedback)
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [DATA_W+1:0] sum_re;
      logic signed [DATA_W+1:0] sum_im;
      logic signed [DATA_W+1:0] diff_re;
      logic signed [DATA_W+1:0] diff_im;
      sum_re  = (DATA_W + 2)'(feedback[l].re) + (DATA_W + 2)'(i_data[l].re);
      sum_im  = (DATA_W + 2)'(feedback[l].im) + (DATA_W + 2)'(i_data[l].im);
      diff_re = (DATA_W + 2)'(feedback[l].re) - (DATA_W + 2)'(i_data[l].re);
      diff_im = (DATA_W + 2)'(feedback[l].im) - (DATA_W + 2)'(i_data[l].im);
      if (SCALE) begin
        sum_re  = halve(sum_re);
        sum_im  = halve(sum_im);
        diff_re = halve(diff_re);
        diff_im = halve(diff_im);
      end
      if (second_half) begin
        out_nxt[l].re  = saturate(sum_re);
        out_nxt[l].im  = saturate(sum_im);
        delay_in[l].re = saturate(diff_re);
        delay_in[l].im = saturate(diff_im);
      end else begin
        out_nxt[l]  = feedback[l];
        delay_in[l] = i_data[l];
      end
    end
  end

  always_ff @(posedge i_clk) out_r <= out_nxt;

  assign o_data = out_r;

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
