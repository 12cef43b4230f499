// =============================================================================
// gsv_prefix_split.sv : prefix sum with each add in two halves
// =============================================================================

module gsv_prefix_split #(
    parameter int N = 16,
    parameter int W = 36
) (
    input  logic                i_clk,
    input  logic [N-1:0][W-1:0] i_in,
    output logic [N-1:0][W-1:0] o_prefix
);

  localparam int LEVELS = $clog2(N);
  localparam int LATENCY = LEVELS + 1;
  localparam int LOW_W = W / 2;
  localparam int HIGH_W = W - LOW_W;

  // ---------------------------------------------------------------------------
  // Levels, span 2^l, one register each
  // ---------------------------------------------------------------------------
  // The high halves run one cycle behind the low halves, so every level adds
  // the carry that the low half of the same level registered a cycle before.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int SPAN = (l == 0) ? 0 : 1 << (l - 1);

    for (genvar i = 0; i < N; i++) begin : g_node
      logic [ LOW_W-1:0] low_r;
      logic [HIGH_W-1:0] high_r;

      if (l == 0) begin : g_input
        assign low_r = i_in[i][LOW_W-1:0];
        always_ff @(posedge i_clk) high_r <= i_in[i][W-1:LOW_W];
      end else if (i >= SPAN) begin : g_add
        logic carry_r;

        always_ff @(posedge i_clk) begin
          {carry_r, low_r} <= (LOW_W + 1)'(g_level[l-1].g_node[i].low_r)
                            + g_level[l-1].g_node[i-SPAN].low_r;
          high_r <= g_level[l-1].g_node[i].high_r + g_level[l-1].g_node[i-SPAN].high_r
                  + HIGH_W'(carry_r);
        end
      end else begin : g_pass
        always_ff @(posedge i_clk) begin
          low_r  <= g_level[l-1].g_node[i].low_r;
          high_r <= g_level[l-1].g_node[i].high_r;
        end
      end
    end
  end

  // Low halves delayed once to line up with the high halves
  for (genvar i = 0; i < N; i++) begin : g_out
    logic [LOW_W-1:0] low_delay_r;

    always_ff @(posedge i_clk) low_delay_r <= g_level[LEVELS].g_node[i].low_r;

    assign o_prefix[i] = {g_level[LEVELS].g_node[i].high_r, low_delay_r};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) !$isunknown(i_in) |-> ##LATENCY !$isunknown(o_prefix));
  a_first_is_input :
  assert property (@(posedge i_clk) !$isunknown(
      i_in[0]
  ) |-> ##LATENCY o_prefix[0] == $past(
      i_in[0], LATENCY
  ));

  if (W < 2) begin : g_width
    $error("the split prefix sum needs at least two bits");
  end

endmodule
