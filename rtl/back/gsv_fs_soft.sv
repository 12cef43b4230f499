// =============================================================================
// gsv_fs_soft.sv : distance of each symbol to its decision boundaries
// =============================================================================

module gsv_fs_soft
  import gsv_pkg::*;
#(
    parameter int P      = 16,
    parameter int SOFT_W = 5,
    parameter int SHIFT  = 5
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  sym_t [P:0]                  i_sym,
    input  logic [P:0][1:0]             i_decision,
    output logic [P:0][1:0][SOFT_W-1:0] o_distance
);

  localparam int SLOTS = P + 1;
  localparam int SUM_W = SYM_W + 2;
  localparam int TOP = (1 << SOFT_W) - 1;

  // Side 0 faces decision + 1 and side 1 faces decision - 1. With u the symbol
  // turned back by its own decision, they are Re u - Im u and Re u + Im u, which
  // are never negative. Both are re - im or re + im up to sign, so the sums are
  // formed beside the decision and only their magnitudes are selected. The
  // magnitude is taken in ones' complement, which is one code low for negative
  // sums and is lost in the shift.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic signed [SUM_W-1:0] difference;
      logic signed [SUM_W-1:0] sum;
      logic [1:0][SUM_W-1:0] magnitude;
      difference = SUM_W'($signed(i_sym[s].re)) - SUM_W'($signed(i_sym[s].im));
      sum = SUM_W'($signed(i_sym[s].re)) + SUM_W'($signed(i_sym[s].im));
      magnitude[0] = difference ^ {SUM_W{difference[SUM_W-1]}};
      magnitude[1] = sum ^ {SUM_W{sum[SUM_W-1]}};
      for (int k = 0; k < 2; k++) begin
        logic [SUM_W-1:0] scaled;
        scaled = magnitude[k[0]^i_decision[s][0]] >> SHIFT;
        if (scaled > SUM_W'(TOP)) o_distance[s][k] = SOFT_W'(TOP);
        else o_distance[s][k] = SOFT_W'(scaled);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Each symbol must lie inside the region of its own decision, so that both
  // signed distances are non-negative before the magnitude is taken. The two
  // distances add up to twice the symbol's projection on its decision axis,
  // less the truncation of each and the ones' complement code.
  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] difference;
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] component;
    logic        [SUM_W-1:0] axis;
    logic        [SUM_W-1:0] total;
    logic                    saturated;

    assign re         = SUM_W'($signed(i_sym[s].re));
    assign im         = SUM_W'($signed(i_sym[s].im));
    assign difference = re - im;
    assign sum        = re + im;
    assign component  = i_decision[s][0] ? im : re;
    assign axis       = component[SUM_W-1] ? SUM_W'(-component) : SUM_W'(component);
    assign total      = (SUM_W'(o_distance[s][0]) + SUM_W'(o_distance[s][1])) << SHIFT;
    assign saturated  = o_distance[s][0] == SOFT_W'(TOP) || o_distance[s][1] == SOFT_W'(TOP);

    a_difference_side :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        difference != '0 |-> difference[SUM_W-1] == (i_decision[s] inside {2'd1, 2'd2}));
    a_sum_side :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sum != '0 |-> sum[SUM_W-1] == i_decision[s][1]);
    a_distance_total :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !saturated |-> total <= 2 * axis && total + SUM_W'(2 << SHIFT) + SUM_W'(2) > 2 * axis);
  end

endmodule
