// =============================================================================
// gsv_cpe_align.sv : lagged slot stream back onto its own beats
// =============================================================================

module gsv_cpe_align #(
    parameter int P      = 16,
    parameter int LAG    = 64,
    parameter int W      = 18,
    parameter int BEAT_W = 8,
    parameter int TAG_W  = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic [$clog2(P + 2)-1:0]        i_count,
    input  logic [       BEAT_W-1:0]        i_beat,
    input  logic [        TAG_W-1:0]        i_tag,
    input  logic [              P:0][W-1:0] i_lag,
    output logic                            o_valid,
    output logic [       BEAT_W-1:0]        o_beat,
    output logic [        TAG_W-1:0]        o_tag,
    output logic [              P:0][W-1:0] o_slot
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Beat u is sent when beat u + DEPTH arrives. By then every symbol of beat u
  // has left the lagged stream, and its slot j sits at window position
  // HIST + LAG - offset + j, where offset is the sum of the last DEPTH counts.
  // The offset takes CHOICES values, so the selection is a small mux.
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int DEPTH = (LAG + P - 2) / (P - 1);
  localparam int HIST = (DEPTH * (P + 1) > LAG) ? DEPTH * (P + 1) - LAG : 1;
  localparam int CHOICES = 2 * DEPTH + 1;
  localparam int CHOICE_W = $clog2(CHOICES);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int SUM_W = COUNT_W + $clog2(DEPTH + 1);
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Beats and counts of the last DEPTH valid beats
  // ---------------------------------------------------------------------------
  logic [   DEPTH-1:0][ BEAT_W-1:0] beat_r;
  logic [   DEPTH-1:0][  TAG_W-1:0] tag_r;
  logic [   DEPTH-1:0][COUNT_W-1:0] count_r;
  logic [  FILL_W-1:0]              fill_r;
  logic [CHOICE_W-1:0]              choice_r;
  logic [   SUM_W-1:0]              count_sum;

  always_comb begin
    count_sum = SUM_W'(i_count);
    for (int d = 0; d < DEPTH - 1; d++) count_sum = count_sum + SUM_W'(count_r[d]);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      beat_r[0] <= i_beat;
      for (int d = 1; d < DEPTH; d++) beat_r[d] <= beat_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r    <= '0;
      count_r  <= '0;
      fill_r   <= '0;
      choice_r <= '0;
    end else if (i_valid) begin
      tag_r[0]   <= i_tag;
      count_r[0] <= i_count;
      for (int d = 1; d < DEPTH; d++) begin
        tag_r[d]   <= tag_r[d-1];
        count_r[d] <= count_r[d-1];
      end
      if (fill_r != FILL_W'(DEPTH)) fill_r <= fill_r + FILL_W'(1);
      choice_r <= CHOICE_W'(count_sum - SUM_W'(DEPTH * (P - 1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot selection
  // ---------------------------------------------------------------------------
  logic [HIST+SLOTS-1:0][W-1:0] window;

  gsv_slot_window #(
      .P(P),
      .H(HIST),
      .W(W)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_count (i_count),
      .i_data  (i_lag),
      .o_window(window)
  );

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      o_slot[j] <= '0;
      for (int k = 0; k < CHOICES; k++) begin
        if (choice_r == CHOICE_W'(k)) o_slot[j] <= window[HIST+LAG-DEPTH*(P-1)-k+j];
      end
    end
    o_beat <= beat_r[DEPTH-1];
  end

  // Every cycle carries the tag of the oldest beat inside the unit: the beat
  // sent, else the oldest one held, else the beat at the input. Tags then
  // leave in input order on valid and invalid cycles alike.
  logic [TAG_W-1:0] oldest_tag;

  always_comb begin
    oldest_tag = i_tag;
    for (int d = 0; d < DEPTH; d++) begin
      if (fill_r == FILL_W'(d + 1)) oldest_tag = tag_r[d];
    end
  end

  // The tag is reset so that the sideband is never unknown. The wide beat
  // record is not, since it is read only with o_valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_tag   <= '0;
    end else begin
      o_valid <= i_valid && fill_r == FILL_W'(DEPTH);
      o_tag   <= oldest_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_choice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r == FILL_W'(DEPTH) |-> choice_r < CHOICE_W'(CHOICES));
  a_tag_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fill_r == FILL_W'(DEPTH) |=> o_tag == $past(
      tag_r[DEPTH-1]
  ));
  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_tag));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));

endmodule
