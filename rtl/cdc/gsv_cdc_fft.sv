// =============================================================================
// gsv_cdc_fft.sv : streaming four-step transform, forward or inverse
// =============================================================================

module gsv_cdc_fft
  import gsv_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P       = 16,
    parameter bit INVERSE = 1'b0,
    parameter int TAG_W   = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic  [TAG_W-1:0] i_tag,
    input  cplx_t [  4*P-1:0] i_data,
    output logic              o_start,
    output logic  [TAG_W-1:0] o_tag,
    output cplx_t [  4*P-1:0] o_data
);

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int T_BITS = $clog2(FFT_T);
  localparam int W_BITS = $clog2(FFT_W);
  localparam bit USE_RAM = FFT_T >= 32;

  // ---------------------------------------------------------------------------
  // Stage order by direction
  // ---------------------------------------------------------------------------
  logic              temporal_in_start;
  cplx_t [FFT_W-1:0] temporal_in;
  logic              temporal_out_start;
  cplx_t [FFT_W-1:0] temporal_out;
  logic              spatial_in_start;
  cplx_t [FFT_W-1:0] spatial_in;
  logic              spatial_out_start;
  cplx_t [FFT_W-1:0] spatial_out;
  logic              cross_in_start;
  cplx_t [FFT_W-1:0] cross_in;
  logic              cross_out_start;
  cplx_t [FFT_W-1:0] cross_out;

  if (!INVERSE) begin : g_forward
    assign temporal_in_start = i_start;
    assign temporal_in       = i_data;
    assign cross_in_start    = temporal_out_start;
    assign cross_in          = temporal_out;
    assign spatial_in_start  = cross_out_start;
    assign spatial_in        = cross_out;
    assign o_start           = spatial_out_start;
    assign o_data            = spatial_out;
  end else begin : g_inverse
    assign spatial_in_start  = i_start;
    assign spatial_in        = i_data;
    assign cross_in_start    = spatial_out_start;
    assign cross_in          = spatial_out;
    assign temporal_in_start = cross_out_start;
    assign temporal_in       = cross_out;
    assign o_start           = temporal_out_start;
    assign o_data            = temporal_out;
  end

  // ---------------------------------------------------------------------------
  // Temporal SDF pipeline
  // ---------------------------------------------------------------------------
  gsv_cdc_temporal #(
      .LANES      (FFT_W),
      .POINTS     (FFT_T),
      .INVERSE    (INVERSE),
      .FIRST_STAGE(INVERSE ? W_BITS : 0),
      .USE_RAM    (USE_RAM)
  ) u_temporal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(temporal_in_start),
      .i_data (temporal_in),
      .o_start(temporal_out_start),
      .o_data (temporal_out)
  );

  // ---------------------------------------------------------------------------
  // Inter-dimension twiddle
  // ---------------------------------------------------------------------------
  gsv_cdc_twiddle #(
      .LANES  (FFT_W),
      .POINTS (FFT_T),
      .SPAN   (FFT_T),
      .CROSS  (1'b1),
      .INVERSE(INVERSE)
  ) u_cross (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cross_in_start),
      .i_data (cross_in),
      .o_start(cross_out_start),
      .o_data (cross_out)
  );

  // ---------------------------------------------------------------------------
  // Spatial transform
  // ---------------------------------------------------------------------------
  gsv_cdc_spatial #(
      .LANES      (FFT_W),
      .INVERSE    (INVERSE),
      .FIRST_STAGE(INVERSE ? 0 : T_BITS)
  ) u_spatial (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(spatial_in_start),
      .i_data (spatial_in),
      .o_start(spatial_out_start),
      .o_data (spatial_out)
  );

  // ---------------------------------------------------------------------------
  // Tag beside the data
  // ---------------------------------------------------------------------------
  localparam int LATENCY = fft_latency(P);

  logic [LATENCY-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_r <= '0;
    else tag_r <= {tag_r[LATENCY-2:0], i_tag};
  end

  assign o_tag = tag_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_start, o_start}));

endmodule
