// =============================================================================
// gsv_prefix.sv : pipelined Kogge-Stone modular prefix sum
// =============================================================================

module gsv_prefix #(
    parameter int N = 16,
    parameter int W = 2
) (
    input  logic                i_clk,
    input  logic [N-1:0][W-1:0] i_in,
    output logic [N-1:0][W-1:0] o_prefix
);

  /* verilator lint_off UNUSEDPARAM */  // read by callers
  localparam int LATENCY = $clog2(N);
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Levels, span 2^l, one register each
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l <= LATENCY; l++) begin : g_level
    logic [N-1:0][W-1:0] node_r;

    if (l == 0) begin : g_input
      assign node_r = i_in;
    end else begin : g_add
      localparam int SPAN = 1 << (l - 1);
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < N; i++) begin
          if (i >= SPAN) node_r[i] <= g_level[l-1].node_r[i] + g_level[l-1].node_r[i-SPAN];
          else node_r[i] <= g_level[l-1].node_r[i];
        end
      end
    end
  end

  assign o_prefix = g_level[LATENCY].node_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) !$isunknown(i_in) |-> ##LATENCY !$isunknown(o_prefix));
  if (LATENCY > 0) begin : g_first
    a_first_is_input :
    assert property (@(posedge i_clk) !$isunknown(
        i_in[0]
    ) |-> ##LATENCY o_prefix[0] == $past(
        i_in[0], LATENCY
    ));
  end

endmodule
