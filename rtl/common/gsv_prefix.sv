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
  // Each node is a signal of its own, for the same reason as in the adder
  // tree: packed levels gave a Verilator model many times larger.
  for (genvar l = 0; l <= LATENCY; l++) begin : g_level
    localparam int SPAN = (l == 0) ? 0 : 1 << (l - 1);

    for (genvar i = 0; i < N; i++) begin : g_node
      logic [W-1:0] node_r;

      if (l == 0) begin : g_input
        assign node_r = i_in[i];
      end else if (i >= SPAN) begin : g_add
        always_ff @(posedge i_clk) begin
          node_r <= g_level[l-1].g_node[i].node_r + g_level[l-1].g_node[i-SPAN].node_r;
        end
      end else begin : g_pass
        always_ff @(posedge i_clk) begin
          node_r <= g_level[l-1].g_node[i].node_r;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_prefix[i] = g_level[LATENCY].g_node[i].node_r;
  end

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
