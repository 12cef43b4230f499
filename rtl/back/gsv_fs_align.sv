// =============================================================================
// gsv_fs_align.sv : frame sync output swap and delay alignment
// =============================================================================

module gsv_fs_align #(
    parameter int P = 16,
    parameter int W = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic [$clog2(P + 2)-1:0]             i_count,
    input  logic [              1:0][P:0][W-1:0] i_data,
    input  logic                                 i_swap,
    input  logic                                 i_anchor,
    input  logic [              2:0]             i_delay,
    output logic [              1:0][P:0][W-1:0] o_data
);

  localparam int SLOTS = P + 1;
  localparam int SLACK = 4;

  logic [1:0][SLACK+SLOTS-1:0][W-1:0] window;
  logic [1:0][      SLOTS-1:0][W-1:0] data_r;

  for (genvar i = 0; i < 2; i++) begin : g_window
    gsv_slot_window #(
        .P(P),
        .H(SLACK),
        .W(W)
    ) u_window (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (i_valid),
        .i_count (i_count),
        .i_data  (i_data[i]),
        .o_window(window[i])
    );
  end

  // The later output is taken from the window as it stood delay slots ago.
  // The delay is held to the window's slack, so that a delay over the range
  // of the assertion still reads a defined slot.
  logic [2:0] delay;

  assign delay = (i_delay > 3'(SLACK)) ? 3'(SLACK) : i_delay;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o < 2; o++) begin
        int source;
        int lag;
        source = o ^ int'(i_swap);
        lag = (source == int'(i_anchor)) ? 0 : int'(delay);
        data_r[o][s] <= window[source][SLACK+s-lag];
      end
    end
  end

  assign o_data = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_delay <= 3'(SLACK));

endmodule
