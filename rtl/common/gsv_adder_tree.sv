// =============================================================================
// gsv_adder_tree.sv : pipelined signed adder tree
// =============================================================================

module gsv_adder_tree #(
    parameter int N     = 16,
    parameter int IN_W  = 16,
    parameter int OUT_W = 20
) (
    input  logic                       i_clk,
    input  logic [    N-1:0][IN_W-1:0] i_in,
    output logic [OUT_W-1:0]           o_sum
);

  /* verilator lint_off UNUSEDPARAM */  // read by callers
  localparam int LATENCY = $clog2(N);
  /* verilator lint_on UNUSEDPARAM */
  localparam int LEAVES = 1 << LATENCY;
  localparam int SUM_W = IN_W + LATENCY;

  // ---------------------------------------------------------------------------
  // Leaves zero padded to a power of two, then one register per level
  // ---------------------------------------------------------------------------
  // Each node is a signal of its own. A packed vector per level puts nodes
  // across word boundaries, which made the Verilator model of a wide tree
  // several megabytes of C++ per instance.
  for (genvar l = 0; l <= LATENCY; l++) begin : g_level
    localparam int NODES = LEAVES >> l;

    for (genvar i = 0; i < NODES; i++) begin : g_node
      logic [SUM_W-1:0] node_r;

      if (l == 0 && i < N) begin : g_input
        assign node_r = SUM_W'($signed(i_in[i]));
      end else if (l == 0) begin : g_zero
        assign node_r = '0;
      end else begin : g_add
        always_ff @(posedge i_clk) begin
          node_r <= g_level[l-1].g_node[2*i].node_r + g_level[l-1].g_node[2*i+1].node_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output, sign extended or wrapped to OUT_W
  // ---------------------------------------------------------------------------
  if (OUT_W >= SUM_W) begin : g_extend
    assign o_sum = OUT_W'($signed(g_level[LATENCY].g_node[0].node_r));
  end else begin : g_wrap
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits are dropped by design
    logic [SUM_W-1:0] root;
    /* verilator lint_on UNUSEDSIGNAL */
    assign root  = g_level[LATENCY].g_node[0].node_r;
    assign o_sum = root[OUT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) !$isunknown(i_in) |-> ##LATENCY !$isunknown(o_sum));

endmodule
