// =============================================================================
// gsv_cdc_temporal.sv : per-lane SDF transform across the cycles of a block
// =============================================================================

module gsv_cdc_temporal
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES       = 64,
    parameter int POINTS      = 64,
    parameter bit INVERSE     = 1'b0,
    parameter int FIRST_STAGE = 0,     // stage number of the whole transform
    parameter bit USE_RAM     = 1'b1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  cplx_t [LANES-1:0] i_data,
    output logic              o_start,
    output cplx_t [LANES-1:0] o_data
);

  localparam int STAGES = $clog2(POINTS);

  // Forward runs delays POINTS/2 down to 1 with the twiddle after each stage.
  // Inverse runs delays 1 up to POINTS/2 with the twiddle ahead of each stage.
  function automatic int stage_delay(input int stage);
    return INVERSE ? (1 << stage) : (POINTS >> (stage + 1));
  endfunction


  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s <= STAGES; s++) begin : g_stage
    logic              start;
    cplx_t [LANES-1:0] data;

    if (s == 0) begin : g_input
      assign start = i_start;
      assign data  = i_data;
    end else begin : g_body
      localparam int DELAY = stage_delay(s - 1);
      localparam bit SCALE = ((FIRST_STAGE + s - 1) % 2) == 1;

      logic              sdf_start;
      cplx_t [LANES-1:0] sdf_data;
      logic              sdf_in_start;
      cplx_t [LANES-1:0] sdf_in_data;

      if (INVERSE && DELAY > 1) begin : g_twiddle_ahead
        gsv_cdc_twiddle #(
            .LANES  (LANES),
            .POINTS (POINTS),
            .SPAN   (2 * DELAY),
            .CROSS  (1'b0),
            .INVERSE(1'b1)
        ) u_twiddle (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_start(g_stage[s-1].start),
            .i_data (g_stage[s-1].data),
            .o_start(sdf_in_start),
            .o_data (sdf_in_data)
        );
      end else begin : g_direct
        assign sdf_in_start = g_stage[s-1].start;
        assign sdf_in_data  = g_stage[s-1].data;
      end

      gsv_cdc_sdf #(
          .LANES  (LANES),
          .POINTS (POINTS),
          .DELAY  (DELAY),
          .SCALE  (SCALE),
          .USE_RAM(USE_RAM)
      ) u_sdf (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_start(sdf_in_start),
          .i_data (sdf_in_data),
          .o_start(sdf_start),
          .o_data (sdf_data)
      );

      if (!INVERSE && DELAY > 1) begin : g_twiddle_after
        gsv_cdc_twiddle #(
            .LANES  (LANES),
            .POINTS (POINTS),
            .SPAN   (2 * DELAY),
            .CROSS  (1'b0),
            .INVERSE(1'b0)
        ) u_twiddle (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_start(sdf_start),
            .i_data (sdf_data),
            .o_start(start),
            .o_data (data)
        );
      end else begin : g_direct_out
        assign start = sdf_start;
        assign data  = sdf_data;
      end
    end
  end

  assign o_start = g_stage[STAGES].start;
  assign o_data  = g_stage[STAGES].data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_start, o_start}));

endmodule
