// =============================================================================
// tb_known.sv : output known after reset
// =============================================================================

module tb_known #(
    parameter string NAME  = "",
    parameter int    WIDTH = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [WIDTH-1:0] i_value
);

  // ---------------------------------------------------------------------------
  // Reset seen
  // ---------------------------------------------------------------------------
  // Set by the first edge that samples the reset asserted. The check starts at
  // the next edge, so a register needs one reset edge to become known.
  logic reset_seen_r = 1'b0;
  int   checks = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen_r <= 1'b1;
    if (reset_seen_r) checks <= checks + 1;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known :
  assert property (@(posedge i_clk) reset_seen_r |-> !$isunknown(i_value))
  else $error("%m: %s has unknown bits (%b)", NAME, i_value);

  final begin
    if (checks == 0) $error("%m: %s never checked, reset was not seen", NAME);
    else $display("known: %s at %0d edges", NAME, checks);
  end

endmodule
