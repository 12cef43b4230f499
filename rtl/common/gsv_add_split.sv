// =============================================================================
// gsv_add_split.sv : two-cycle add or subtract in two halves
// =============================================================================

module gsv_add_split #(
    parameter int W        = 36,
    parameter bit SUBTRACT = 1'b0
) (
    input  logic         i_clk,
    input  logic [W-1:0] i_a,
    input  logic [W-1:0] i_b,
    output logic [W-1:0] o_sum
);

  /* verilator lint_off UNUSEDPARAM */  // read by callers
  localparam int LATENCY = 2;
  /* verilator lint_on UNUSEDPARAM */

  localparam int LOW_W = W / 2;
  localparam int HIGH_W = W - LOW_W;

  logic [     W-1:0] operand;
  logic [ LOW_W-1:0] low_r;
  logic              carry_r;
  logic [HIGH_W-1:0] high_a_r;
  logic [HIGH_W-1:0] high_b_r;
  logic [ LOW_W-1:0] low_delay_r;
  logic [HIGH_W-1:0] high_r;

  // Subtraction as a plus the complement of b plus one
  assign operand = SUBTRACT ? ~i_b : i_b;

  // ---------------------------------------------------------------------------
  // Low half with its carry
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    {carry_r, low_r} <= (LOW_W + 1)'(i_a[LOW_W-1:0]) + operand[LOW_W-1:0] + (LOW_W + 1)'(SUBTRACT);
    high_a_r         <= i_a[W-1:LOW_W];
    high_b_r         <= operand[W-1:LOW_W];
  end

  // ---------------------------------------------------------------------------
  // High half one cycle later
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    high_r      <= high_a_r + high_b_r + HIGH_W'(carry_r);
    low_delay_r <= low_r;
  end

  assign o_sum = {high_r, low_delay_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_sum :
  assert property (@(posedge i_clk) !$isunknown(
      {i_a, i_b}
  ) |-> ##LATENCY o_sum == (SUBTRACT ? $past(
      i_a - i_b, LATENCY
  ) : $past(
      i_a + i_b, LATENCY
  )));

  if (W < 2) begin : g_width
    $error("the split add needs at least two bits");
  end

endmodule
