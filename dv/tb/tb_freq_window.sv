// =============================================================================
// tb_freq_window.sv : frequency measurement on the committed set alone
// =============================================================================

module tb_freq_window
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input sb_t      i_sb,
    input tr_ctrl_t i_ctrl
);

  // Cycles from a beat at the timing-recovery input to the first detector
  // output that holds it, from the loop latency table of the timing datasheet
  // (accumulator 3, interpolator 7, products 3, adder trees, sum and
  // determinant 11), one cycle of lookahead, and the rest of the window
  localparam int TREE_LAT = $clog2(2 * P + 1);
  localparam int WINDOW = (P >= 128) ? 1 : 128 / P;
  localparam int NEED = 1 + 3 + 7 + 3 + TREE_LAT + 11 + (WINDOW - 1);

  bit     enabled = 1'b0;
  longint cycle = 0;
  longint tag_cycle = -1;
  logic   tag_r = 1'b0;
  int     requests = 0;

  initial enabled = $test$plusargs("FREQ_WINDOW_CHECK");

  // FREQ_EST is sampled in the cycle it is high, with that cycle's beat
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n !== 1'b1) begin
      tag_cycle <= -1;
    end else begin
      if (enabled && i_ctrl.freq_est) begin
        requests <= requests + 1;
        if (tag_cycle < 0) begin
          $error("freq window: FREQ_EST before any valid beat at the timing input");
        end else if (cycle - tag_cycle < NEED) begin
          $error(
              "freq window: FREQ_EST %0d cycles after the set tag changed at the timing input, needs %0d",
              cycle - tag_cycle, NEED);
        end else begin
          $display(
              "freq window: FREQ_EST %0d cycles after the set tag changed at the timing input, needs %0d",
              cycle - tag_cycle, NEED);
        end
      end
      if (i_sb.valid === 1'b1 && (tag_cycle < 0 || i_sb.set != tag_r)) begin
        tag_cycle <= cycle;
        tag_r     <= i_sb.set;
      end
    end
  end

  final begin
    if (enabled && requests == 0) $error("freq window: no FREQ_EST seen");
  end

endmodule
