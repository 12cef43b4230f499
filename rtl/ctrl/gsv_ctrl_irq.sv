// =============================================================================
// gsv_ctrl_irq.sv : interrupt status and request
// =============================================================================

module gsv_ctrl_irq
  import gsv_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [IRQ_N-1:0] i_events,
    input  word_t             i_clear,
    input  word_t             i_enable,
    input  word_t             i_enable_nxt,
    output word_t             o_status,
    output logic              o_irq
);

  word_t irq_status_r;
  word_t irq_status_nxt;
  logic  irq_r;

  // Events set their bits in the cycle that a write clears them
  assign irq_status_nxt = (irq_status_r & ~i_clear) | word_t'(i_events);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & i_enable_nxt);
    end
  end

  assign o_status = irq_status_r;
  assign o_irq    = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & i_enable));

  a_event_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (irq_status_r & $past(
      word_t'(i_events)
  )) == $past(
      word_t'(i_events)
  ));

  a_reserved_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_status_r[DATA_W-1:IRQ_N] == '0);
`endif

endmodule
