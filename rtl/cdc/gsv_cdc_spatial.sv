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
      gsv_cdc_spatial_stage #(
          .LANES  (LANES),
          .SPAN   (LANES >> s),
          .INVERSE(INVERSE),
          .SCALE  (((FIRST_STAGE + s - 1) % 2) == 1)
      ) u_stage (
          .i_clk (i_clk),
          .i_data(g_stage[s-1].data),
          .o_data(data)
      );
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
