// =============================================================================
// gsv_tr_elastic.sv : sample to symbol packing elastic stage
// =============================================================================

module gsv_tr_elastic #(
    parameter int P = 16,
    parameter int W = 42
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic [$clog2(2*P+2)-1:0]               i_count,
    input  logic [            2*P:0][W-1:0]        i_data,
    output logic                                   o_valid,
    output logic [  $clog2(P+2)-1:0]               o_count,
    output logic [              P:0][  1:0][W-1:0] o_data,
    output logic [              2:0]               o_fill,
    output logic                                   o_held,
    output logic                                   o_err
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int IN_N = 2 * P + 1;
  localparam int IN_CNT_W = $clog2(2 * P + 2);
  localparam int BUF_N = 4;
  localparam int FILL_W = 3;
  localparam int CAT_N = 2 * SLOTS;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [  BUF_N-1:0][W-1:0] buf_r;
  logic [  BUF_N-1:0][W-1:0] buf_nxt;
  logic [ FILL_W-1:0]        fill_r;
  logic [ FILL_W-1:0]        fill_nxt;

  logic                      legal;
  logic                      take;
  logic                      odd;
  logic [COUNT_W-1:0]        out_count;
  logic [  CAT_N-1:0][W-1:0] cat;

  assign legal = (i_count >= IN_CNT_W'(2 * P - 1)) && (i_count <= IN_CNT_W'(2 * P + 1));
  assign take = i_valid && legal;
  assign odd = fill_r[0];
  assign out_count = COUNT_W'(P - 1) + COUNT_W'(fill_r[FILL_W-1:1]);

  // ---------------------------------------------------------------------------
  // Buffered samples ahead of the new ones
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < CAT_N; i++) begin
      cat[i] = '0;
      for (int f = 0; f <= BUF_N; f++) begin
        if (int'(fill_r) == f) begin
          if (i < f) cat[i] = buf_r[i];
          else if (i - f < IN_N) cat[i] = i_data[i-f];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leftover samples and fill
  // ---------------------------------------------------------------------------
  // Every buffered sample leaves in this beat, so the leftover comes from the
  // input alone at an offset set by the odd sample.
  always_comb begin
    for (int k = 0; k < BUF_N; k++) begin
      buf_nxt[k] = '0;
      if (odd) buf_nxt[k] = i_data[2*P-3+k];
      else if (2 * P - 2 + k < IN_N) buf_nxt[k] = i_data[2*P-2+k];
    end
    fill_nxt = FILL_W'(odd) + FILL_W'(i_count - IN_CNT_W'(2 * P - 2));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (take) begin
      fill_r <= fill_nxt;
    end else if (i_valid) begin
      fill_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) buf_r <= buf_nxt;
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_err   <= 1'b0;
      o_count <= '0;
    end else begin
      o_valid <= take;
      o_err   <= i_valid && !legal;
      o_count <= out_count;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      o_data[s][0] <= cat[2*s];
      o_data[s][1] <= cat[2*s+1];
    end
  end

  assign o_fill = fill_r;
  assign o_held = odd;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (fill_r <= FILL_W'(BUF_N));
      assert (!o_valid || (o_count >= COUNT_W'(P - 1) && o_count <= COUNT_W'(P + 1)));
      if (take) assert (fill_nxt >= FILL_W'(1) && fill_nxt <= FILL_W'(BUF_N));
      if (take) assert (2 * int'(out_count) <= int'(fill_r) + int'(i_count));
    end
  end
`else
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(BUF_N));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_count >= COUNT_W'(P - 1) && o_count <= COUNT_W'(P + 1)));
  a_fill_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (fill_nxt >= FILL_W'(1) && fill_nxt <= FILL_W'(BUF_N)));
  a_enough_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (2 * int'(out_count) <= int'(fill_r) + int'(i_count)));
  a_err_recentres :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !legal) |=> (fill_r == '0 && !o_valid && o_err));
`endif

endmodule
