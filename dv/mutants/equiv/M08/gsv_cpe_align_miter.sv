// =============================================================================
// gsv_cpe_align_miter.sv : slot alignment, original against mutant
// =============================================================================

module gsv_cpe_align_miter #(
    parameter int P      = 16,
    parameter int LAG    = 64,
    parameter int W      = 36,
    parameter int BEAT_W = 8,
    parameter int TAG_W  = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_valid,
    input logic [$clog2(P + 2)-1:0]        i_count,
    input logic [       BEAT_W-1:0]        i_beat,
    input logic [        TAG_W-1:0]        i_tag,
    input logic [              P:0][W-1:0] i_lag
);

  // ---------------------------------------------------------------------------
  // Both copies on the same inputs
  // ---------------------------------------------------------------------------
  logic                     gold_valid;
  logic [BEAT_W-1:0]        gold_beat;
  logic [ TAG_W-1:0]        gold_tag;
  logic [       P:0][W-1:0] gold_slot;
  logic                     gate_valid;
  logic [BEAT_W-1:0]        gate_beat;
  logic [ TAG_W-1:0]        gate_tag;
  logic [       P:0][W-1:0] gate_slot;

  gsv_cpe_align #(
      .P     (P),
      .LAG   (LAG),
      .W     (W),
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_gold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_count(i_count),
      .i_beat (i_beat),
      .i_tag  (i_tag),
      .i_lag  (i_lag),
      .o_valid(gold_valid),
      .o_beat (gold_beat),
      .o_tag  (gold_tag),
      .o_slot (gold_slot)
  );

  gsv_cpe_align_mutant #(
      .P     (P),
      .LAG   (LAG),
      .W     (W),
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_count(i_count),
      .i_beat (i_beat),
      .i_tag  (i_tag),
      .i_lag  (i_lag),
      .o_valid(gate_valid),
      .o_beat (gate_beat),
      .o_tag  (gate_tag),
      .o_slot (gate_slot)
  );

  // ---------------------------------------------------------------------------
  // Reset first, then equal outputs
  // ---------------------------------------------------------------------------
  // The count range is the input contract that the module asserts itself.
  // Beat and slot data are compared only with o_valid because they are not
  // reset and start from unrelated values in the two copies.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_valid) assume (i_count >= ($clog2(P + 2))'(P - 1) && i_count <= ($clog2(P + 2))'(P + 1));
    if (started_r) begin
      a_valid : assert (gold_valid == gate_valid);
      a_tag : assert (gold_tag == gate_tag);
      if (gold_valid) begin
        a_beat : assert (gold_beat == gate_beat);
        a_slot : assert (gold_slot == gate_slot);
      end
    end
  end

endmodule
