// =============================================================================
// gsv_slot_window.sv : history plus current beat slot window
// =============================================================================

module gsv_slot_window #(
    parameter int P = 16,
    parameter int H = 8,
    parameter int W = 24
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic [$clog2(P + 2)-1:0]        i_count,
    input  logic [              P:0][W-1:0] i_data,
    output logic [            H+P:0][W-1:0] o_window
);

  localparam int COUNT_W = $clog2(P + 2);
  /* verilator lint_off UNUSEDPARAM */  // read by callers
  localparam int LATENCY = 0;
  /* verilator lint_on UNUSEDPARAM */

  logic [H-1:0][W-1:0] hist_r;
  logic [H-1:0][W-1:0] hist_nxt;

  assign o_window = {i_data, hist_r};

  // ---------------------------------------------------------------------------
  // History update, 3:1 mux per symbol by count
  // ---------------------------------------------------------------------------
  always_comb begin
    hist_nxt = hist_r;
    for (int j = 0; j < H; j++) begin
      case (i_count)
        COUNT_W'(P - 1): hist_nxt[j] = o_window[j+P-1];
        COUNT_W'(P + 1): hist_nxt[j] = o_window[j+P+1];
        default:         hist_nxt[j] = o_window[j+P];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hist_r <= '0;
    else if (i_valid) hist_r <= hist_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_count == COUNT_W'(P - 1) || i_count == COUNT_W'(P) ||
                   i_count == COUNT_W'(P + 1)));

endmodule
