// =============================================================================
// gsv_cdc_twiddle.sv : per-cycle twiddle multiply on every lane
// =============================================================================

module gsv_cdc_twiddle
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES   = 64,
    parameter int POINTS  = 64,
    parameter int SPAN    = 64,    // butterfly group of a temporal stage
    parameter bit CROSS   = 1'b0,  // inter-dimension twiddle of the four-step
    parameter bit INVERSE = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  cplx_t [LANES-1:0] i_data,
    output logic              o_start,
    output cplx_t [LANES-1:0] o_data
);

  // A span-4 stage turns without a multiply, in one cycle
  localparam bit QUARTER = !CROSS && (SPAN == 4);
  localparam int LATENCY = QUARTER ? 1 : MUL_LATENCY;
  localparam int COUNT_W = $clog2(POINTS);
  localparam int GROUP = (LANES < 8) ? LANES : 8;
  localparam int GROUPS = LANES / GROUP;

  // ---------------------------------------------------------------------------
  // Cycle within the block
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else if (i_start) count_r <= COUNT_W'(1);
    else count_r <= count_r + 1'b1;
  end

  assign position = i_start ? '0 : count_r;

  // ---------------------------------------------------------------------------
  // Lane groups
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    gsv_cdc_twiddle_group #(
        .LANES     (GROUP),
        .FIRST_LANE(g * GROUP),
        .POINTS    (POINTS),
        .SPAN      (SPAN),
        .CROSS     (CROSS),
        .INVERSE   (INVERSE)
    ) u_group (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_position(position),
        .i_data    (i_data[g*GROUP+:GROUP]),
        .o_data    (o_data[g*GROUP+:GROUP])
    );
  end

  // ---------------------------------------------------------------------------
  // Start of the output block
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_r <= '0;
    else start_r <= LATENCY'({start_r, i_start});
  end

  assign o_start = start_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));

  a_whole_groups :
  assert property (@(posedge i_clk) LANES % GROUP == 0);

endmodule
