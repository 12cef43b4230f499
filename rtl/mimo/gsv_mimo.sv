// =============================================================================
// gsv_mimo.sv : 2x2 T/2-spaced MIMO filter
// =============================================================================

module gsv_mimo
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input sb_t                                i_sb,
    input logic        [$clog2(P+2)-1:0]      i_count,
    input smp_t        [            P:0][1:0] i_x,
    input smp_t        [            P:0][1:0] i_y,
    input logic        [      SEQ_W-1:0]      i_seq,
    input logic        [            P:0]      i_err,
    input param_bank_t                        i_bank,

    input tap_set_t                   i_taps,
    input logic                       i_tap_load,
    input logic signed [OFFSET_W-1:0] i_offset,

    // Tap read port for the monitors, {filter, index}, data one cycle later
    input  logic [6:0] i_tap_addr,
    output tap_t       o_tap_data,

    output sb_t                    o_sb,
    output logic [$clog2(P+2)-1:0] o_count,
    output sym_t [            P:0] o_x,
    output sym_t [            P:0] o_y,
    output logic [      SEQ_W-1:0] o_seq,
    output logic [            P:0] o_err
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int S = SLACK_SYM;
  localparam int CENTRE = (MAX_TAPS - 1) / 2;
  localparam int HIST = (MAX_TAPS + 1) / 2 + 2 * S - 1;  // 23 symbols
  localparam int WIN = HIST + SLOTS;
  localparam int SEL = WIN - 2 * S;  // shifted window, symbols
  localparam int SYM_BITS = 4 * $bits(smp_t);  // x0, x1, y0, y1
  localparam int SLICE_LATENCY = 2 + $clog2(2 * MAX_TAPS) + 2;
  localparam int LATENCY = 2 + SLICE_LATENCY;

  typedef logic [SYM_BITS-1:0] sym_bits_t;

  // ---------------------------------------------------------------------------
  // Slot window
  // ---------------------------------------------------------------------------
  sym_bits_t [SLOTS-1:0] in_sym;
  sym_bits_t [  WIN-1:0] window;
  sym_bits_t [  WIN-1:0] window_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) in_sym[s] = {i_y[s][1], i_y[s][0], i_x[s][1], i_x[s][0]};
  end

  gsv_slot_window #(
      .P(P),
      .H(HIST),
      .W(SYM_BITS)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_sb.valid),
      .i_count (i_count),
      .i_data  (in_sym),
      .o_window(window)
  );

  always_ff @(posedge i_clk) window_r <= window;

  // ---------------------------------------------------------------------------
  // Tap capture
  // ---------------------------------------------------------------------------
  tap_set_t                   taps_r;
  logic signed [OFFSET_W-1:0] offset_r;
  tap_set_t                   spike;

  always_comb begin
    spike = '0;
    spike[FILT_XX][CENTRE].re = TAP_W'(1 << (TAP_W - 2));
    spike[FILT_YY][CENTRE].re = TAP_W'(1 << (TAP_W - 2));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r   <= spike;
      offset_r <= '0;
    end else if (i_tap_load) begin
      taps_r   <= i_taps;
      offset_r <= i_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Sideband pipeline
  // ---------------------------------------------------------------------------
  sb_t  [LATENCY-1:0]              sb_r;
  logic [LATENCY-1:0][COUNT_W-1:0] count_r;
  logic [LATENCY-1:0][  SEQ_W-1:0] seq_r;
  logic [LATENCY-1:0][  SLOTS-1:0] err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_r <= '0;
    end else begin
      sb_r[0] <= i_sb;
      for (int d = 1; d < LATENCY; d++) sb_r[d] <= sb_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    count_r[0] <= i_count;
    seq_r[0]   <= i_seq;
    err_r[0]   <= i_err;
    for (int d = 1; d < LATENCY; d++) begin
      count_r[d] <= count_r[d-1];
      seq_r[d]   <= seq_r[d-1];
      err_r[d]   <= err_r[d-1];
    end
  end

  assign o_sb    = sb_r[LATENCY-1];
  assign o_count = count_r[LATENCY-1];
  assign o_seq   = seq_r[LATENCY-1];
  assign o_err   = err_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Offset shift, once per beat
  // ---------------------------------------------------------------------------
  sym_bits_t [SEL-1:0] sel_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < SEL; q++) begin
      sel_r[q] <= window_r[q];
      for (int c = -S; c <= S; c++) begin
        if (offset_r == OFFSET_W'(c)) sel_r[q] <= window_r[q+c+S];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap count mask, from the bank of the beat
  // ---------------------------------------------------------------------------
  logic [4:0] half_r;
  tap_set_t taps_mask_r;

  always_ff @(posedge i_clk) half_r <= i_bank[i_sb.set].num_taps >> 1;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        if (i - CENTRE <= int'(half_r) && CENTRE - i <= int'(half_r))
          taps_mask_r[f][i] <= taps_r[f][i];
        else taps_mask_r[f][i] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap read port, the taps as the filter applies them
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_tap_addr[4:0] < 5'(MAX_TAPS)) o_tap_data <= taps_mask_r[i_tap_addr[6:5]][i_tap_addr[4:0]];
    else o_tap_data <= '0;
  end

  // ---------------------------------------------------------------------------
  // Butterfly slices
  // ---------------------------------------------------------------------------
  // Slot s, tap i reads flat sample 2 s + 31 - i of the shifted window.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    smp_t [MAX_TAPS-1:0] win_x;
    smp_t [MAX_TAPS-1:0] win_y;

    for (genvar i = 0; i < MAX_TAPS; i++) begin : g_tap
      localparam int FLAT = 2 * s + 2 * HIST + 1 - 4 * S - i;
      localparam int SYM = FLAT / 2;
      localparam int HALF = FLAT % 2;
      assign win_x[i] = sel_r[SYM][HALF*$bits(smp_t)+:$bits(smp_t)];
      assign win_y[i] = sel_r[SYM][(2+HALF)*$bits(smp_t)+:$bits(smp_t)];
    end

    gsv_mimo_slice u_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_win_x(win_x),
        .i_win_y(win_y),
        .i_taps (taps_mask_r),
        .o_x    (o_x[s]),
        .o_y    (o_y[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_load |-> (i_offset >= -OFFSET_W'(S) && i_offset <= OFFSET_W'(S)));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb.valid |-> (i_count == COUNT_W'(P - 1) || i_count == COUNT_W'(P) ||
                      i_count == COUNT_W'(P + 1)));

  a_num_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb.valid |-> (i_bank[i_sb.set].num_taps >= 5'(MIN_TAPS) &&
                      i_bank[i_sb.set].num_taps[0]));

  a_err_below_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err >> i_count) == '0);

  a_sb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));

  a_out_err_below_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb.valid |-> ((o_err >> o_count) == '0));

endmodule
