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
  // Leaves, zero padded to a power of two
  // ---------------------------------------------------------------------------
  logic [LEAVES-1:0][SUM_W-1:0] leaf;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < N) begin : g_input
      assign leaf[i] = SUM_W'($signed(i_in[i]));
    end else begin : g_zero
      assign leaf[i] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Levels, one register each
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l <= LATENCY; l++) begin : g_level
    localparam int NODES = LEAVES >> l;
    logic [NODES-1:0][SUM_W-1:0] node_r;

    if (l == 0) begin : g_leaf
      assign node_r = leaf;
    end else begin : g_add
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < NODES; i++) begin
          node_r[i] <= g_level[l-1].node_r[2*i] + g_level[l-1].node_r[2*i+1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output, sign extended or wrapped to OUT_W
  // ---------------------------------------------------------------------------
  if (OUT_W >= SUM_W) begin : g_extend
    assign o_sum = OUT_W'($signed(g_level[LATENCY].node_r[0]));
  end else begin : g_wrap
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits are dropped by design
    logic [SUM_W-1:0] root;
    /* verilator lint_on UNUSEDSIGNAL */
    assign root  = g_level[LATENCY].node_r[0];
    assign o_sum = root[OUT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) !$isunknown(i_in) |-> ##LATENCY !$isunknown(o_sum));

endmodule
