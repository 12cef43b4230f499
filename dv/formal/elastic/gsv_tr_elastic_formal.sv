// =============================================================================
// gsv_tr_elastic_formal.sv : sequence-numbered harness for the elastic proof
// =============================================================================

module gsv_tr_elastic_formal #(
    parameter int P = 2,
    parameter int W = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_valid,
    input logic [$clog2(2*P+2)-1:0] i_count
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int IN_N = 2 * P + 1;

  logic [IN_N-1:0][W-1:0] data;
  logic [W-1:0] in_seq_r;
  logic [W-1:0] out_seq_r;
  logic o_valid;
  logic [COUNT_W-1:0] o_count;
  logic [SLOTS-1:0][1:0][W-1:0] o_data;
  logic [2:0] o_fill;
  logic o_held;
  logic o_err;

  // ---------------------------------------------------------------------------
  // Input samples carry consecutive sequence numbers
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < IN_N; i++) data[i] = in_seq_r + W'(i);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      if (i_valid) in_seq_r <= in_seq_r + W'(i_count);
      if (o_valid) out_seq_r <= out_seq_r + W'(2 * o_count);
    end
  end

  gsv_tr_elastic #(
      .P(P),
      .W(W)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_count(i_count),
      .i_data (data),
      .o_valid(o_valid),
      .o_count(o_count),
      .o_data (o_data),
      .o_fill (o_fill),
      .o_held (o_held),
      .o_err  (o_err)
  );

  // ---------------------------------------------------------------------------
  // Every sample leaves once, in order
  // ---------------------------------------------------------------------------
  logic [W-1:0] pending;

  assign pending = in_seq_r - out_seq_r;

`ifdef FORMAL
  logic past_valid_r;

  initial past_valid_r = 1'b0;
  always_ff @(posedge i_clk) past_valid_r <= 1'b1;

  always @(*) begin
    if (!past_valid_r) assume (!i_rst_n);
    assume (i_count >= $bits(i_count)'(2 * P - 1) && i_count <= $bits(i_count)'(2 * P + 1));
  end

  always @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      assert (!o_err);
      if (o_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          for (int h = 0; h < 2; h++) begin
            if (2 * s + h < 2 * int'(o_count)) assert (o_data[s][h] == out_seq_r + W'(2 * s + h));
          end
        end
        assert (pending == W'(o_fill) + W'(2 * o_count));
      end else begin
        assert (pending == W'(o_fill));
      end
      for (int k = 0; k < 4; k++) begin
        if (k < int'(o_fill)) assert (u_dut.buf_r[k] == in_seq_r - W'(o_fill) + W'(k));
      end
      assert (o_held == pending[0]);
    end
  end
`else
  int failures = 0;

  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_err)
  else begin
    failures++;
    $error("a_no_err");
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar h = 0; h < 2; h++) begin : g_half
      a_in_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_valid && 2 * s + h < 2 * int'(o_count) |-> o_data[s][h] == out_seq_r + W'(2 * s + h))
      else begin
        failures++;
        $error("a_in_order slot %0d half %0d", s, h);
      end
    end
  end

  a_pending_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> pending == W'(o_fill) + W'(2 * o_count))
  else begin
    failures++;
    $error("a_pending_out");
  end
  a_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> pending == W'(o_fill))
  else begin
    failures++;
    $error("a_pending_held");
  end

  for (genvar k = 0; k < 4; k++) begin : g_buffer
    a_buffer_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        k < int'(o_fill) |-> u_dut.buf_r[k] == in_seq_r - W'(o_fill) + W'(k))
    else begin
      failures++;
      $error("a_buffer_order row %0d", k);
    end
  end

  a_held_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_held == pending[0])
  else begin
    failures++;
    $error("a_held_parity");
  end
`endif

endmodule
