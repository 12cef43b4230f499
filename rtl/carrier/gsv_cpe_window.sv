// =============================================================================
// gsv_cpe_window.sv : sliding window sum per slot
// =============================================================================

module gsv_cpe_window
  import gsv_pkg::*;
#(
    parameter int P     = 16,
    parameter int IN_W  = 18,
    parameter int SUM_W = 24
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic [$clog2(P + 2)-1:0]            i_count,
    input  logic [              6:0]            i_length,
    input  logic [              P:0][ IN_W-1:0] i_re,
    input  logic [              P:0][ IN_W-1:0] i_im,
    output logic                                o_valid,
    output logic [$clog2(P + 2)-1:0]            o_count,
    output logic [              P:0][SUM_W-1:0] o_re,
    output logic [              P:0][SUM_W-1:0] o_im
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int LAG = MAX_WIN / 2;
  localparam int HIST = MAX_WIN + 1;
  localparam int SPAN = MAX_WIN / 2 - MIN_WIN / 2 + 1;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1 + PREFIX_LAT + 3;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [SUM_W-1:0] re;
    logic [SUM_W-1:0] im;
  } sum_t;

  // ---------------------------------------------------------------------------
  // Masked terms
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][SUM_W-1:0] term_re_r;
  logic [  SLOTS-1:0][SUM_W-1:0] term_im_r;
  logic                          valid_term_r;
  logic [COUNT_W-1:0]            count_term_r;
  logic [        6:0]            length_term_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (i_valid && COUNT_W'(i) < i_count) begin
        term_re_r[i] <= SUM_W'($signed(i_re[i]));
        term_im_r[i] <= SUM_W'($signed(i_im[i]));
      end else begin
        term_re_r[i] <= '0;
        term_im_r[i] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_term_r  <= 1'b0;
      count_term_r  <= '0;
      length_term_r <= 7'(MIN_WIN);
    end else begin
      valid_term_r <= i_valid;
      count_term_r <= i_count;
      length_term_r <= (i_length < 7'(MIN_WIN)) ? 7'(MIN_WIN) :
                       (i_length > 7'(MAX_WIN)) ? 7'(MAX_WIN) : i_length;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat prefix sums
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][SUM_W-1:0] prefix_re;
  logic [  SLOTS-1:0][SUM_W-1:0] prefix_im;
  logic                          valid_prefix;
  logic [COUNT_W-1:0]            count_prefix;
  logic [        5:0]            span_back_term;
  logic [        5:0]            span_ahead_term;
  logic [        5:0]            span_back_prefix;
  logic [        5:0]            span_ahead_prefix;

  // Slot i of the output is the symbol LAG positions before input slot i. Its
  // window reaches span_back symbols back and span_ahead symbols ahead, with
  // span_back = length / 2 and span_ahead = length - 1 - span_back, which is
  // length plus the complement of span_back.
  assign span_back_term  = length_term_r[6:1];
  assign span_ahead_term = 6'(length_term_r + ~{1'b0, span_back_term});

  gsv_prefix #(
      .N(SLOTS),
      .W(SUM_W)
  ) u_prefix_re (
      .i_clk   (i_clk),
      .i_in    (term_re_r),
      .o_prefix(prefix_re)
  );

  gsv_prefix #(
      .N(SLOTS),
      .W(SUM_W)
  ) u_prefix_im (
      .i_clk   (i_clk),
      .i_in    (term_im_r),
      .o_prefix(prefix_im)
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W + 12),
      .N    (PREFIX_LAT),
      .RESET(1'b1)
  ) u_delay_prefix (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_term_r, count_term_r, span_back_term, span_ahead_term}),
      .o_data ({valid_prefix, count_prefix, span_back_prefix, span_ahead_prefix})
  );

  // ---------------------------------------------------------------------------
  // Running sums across beats
  // ---------------------------------------------------------------------------
  // Window sums are differences of running sums, so both wrap modulo 2^SUM_W.
  sum_t [  SLOTS-1:0] running_r;
  sum_t               carry_r;
  logic               valid_running_r;
  logic [COUNT_W-1:0] count_running_r;
  logic [   SPAN-1:0] end_select_r;
  logic [   SPAN-1:0] start_select_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      running_r[i].re <= carry_r.re + prefix_re[i];
      running_r[i].im <= carry_r.im + prefix_im[i];
    end
  end

  // The window ends are decoded here, so that the next stage is a plain
  // one-hot mux.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r         <= '0;
      valid_running_r <= 1'b0;
      count_running_r <= '0;
      end_select_r    <= SPAN'(1);
      start_select_r  <= SPAN'(1);
    end else begin
      if (valid_prefix) begin
        carry_r.re <= carry_r.re + prefix_re[SLOTS-1];
        carry_r.im <= carry_r.im + prefix_im[SLOTS-1];
      end
      valid_running_r <= valid_prefix;
      count_running_r <= count_prefix;
      for (int k = 0; k < SPAN; k++) begin
        end_select_r[k]   <= span_ahead_prefix == 6'(MIN_WIN / 2 - 1 + k);
        start_select_r[k] <= span_back_prefix == 6'(MIN_WIN / 2 + k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window ends by length
  // ---------------------------------------------------------------------------
  sum_t [HIST+SLOTS-1:0] window;
  sum_t [     SLOTS-1:0] end_r;
  sum_t [     SLOTS-1:0] start_r;
  logic                  valid_ends_r;
  logic [   COUNT_W-1:0] count_ends_r;

  gsv_slot_window #(
      .P(P),
      .H(HIST),
      .W($bits(sum_t))
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_running_r),
      .i_count (count_running_r),
      .i_data  (running_r),
      .o_window(window)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      sum_t end_sum;
      sum_t start_sum;
      end_sum   = '0;
      start_sum = '0;
      for (int k = 0; k < SPAN; k++) begin
        end_sum = end_sum | (window[HIST-LAG+i+MIN_WIN/2-1+k] & {$bits(sum_t) {end_select_r[k]}});
        start_sum = start_sum |
            (window[HIST-LAG-1+i-MIN_WIN/2-k] & {$bits(sum_t) {start_select_r[k]}});
      end
      end_r[i]   <= end_sum;
      start_r[i] <= start_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_ends_r <= 1'b0;
      count_ends_r <= '0;
    end else begin
      valid_ends_r <= valid_running_r;
      count_ends_r <= count_running_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      o_re[i] <= end_r[i].re - start_r[i].re;
      o_im[i] <= end_r[i].im - start_r[i].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_count <= '0;
    end else begin
      o_valid <= valid_ends_r;
      o_count <= count_ends_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      length_term_r >= 7'(MIN_WIN) && length_term_r <= 7'(MAX_WIN));
  a_span_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      7'(span_back_term) + 7'(span_ahead_term) + 7'd1 == length_term_r);
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_running_r |-> $onehot(
      end_select_r
  ) && $onehot(
      start_select_r
  ));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));

endmodule
