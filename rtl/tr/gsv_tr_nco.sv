// =============================================================================
// gsv_tr_nco.sv : interpolator phase, basepoints and mu per sample
// =============================================================================

module gsv_tr_nco
  import gsv_tr_pkg::*;
  import gsv_tr_warp_pkg::*;
#(
    parameter int P = 16,
    parameter int MU_W = 10
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_advance,
    input  logic signed [      DELTA_W-1:0]           i_delta,
    input  logic                                      i_corr_valid,
    input  logic signed [      DELTA_W+2:0]           i_corr,
    output logic                                      o_valid,
    output logic        [$clog2(2*P+2)-1:0]           o_count,
    output logic                                      o_parity,
    output logic                                      o_late,
    output logic        [            2*P:0][     1:0] o_base,
    output logic        [            2*P:0][MU_W-1:0] o_mu
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FRAC_W = DELTA_W;
  localparam int POS_W = FRAC_W + 3;
  localparam int OUT_N = 2 * P + 1;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int LOG_2P = $clog2(2 * P);
  localparam int PROD_W = DELTA_W + LOG_2P + 1;
  localparam int LATENCY = 3;
  localparam int BIN_W = $clog2(WARP_ENTRIES);
  localparam bit WARP_EN = P >= 64;

  typedef logic signed [POS_W-1:0] pos_t;

  typedef logic signed [PROD_W-1:0] prod_t;

  localparam pos_t ONE = pos_t'(1) <<< FRAC_W;

  // ---------------------------------------------------------------------------
  // Step base from delta
  // ---------------------------------------------------------------------------
  pos_t delta_wide;
  pos_t delta_beat;
  pos_t delta_base_r;
  pos_t short_base_r;
  pos_t even_base_r;
  pos_t long_base_r;
  pos_t thresh_short_base_r;
  pos_t thresh_long_base_r;

  assign delta_wide = pos_t'(i_delta);
  assign delta_beat = delta_wide <<< LOG_2P;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_base_r        <= '0;
      short_base_r        <= -ONE;
      even_base_r         <= '0;
      long_base_r         <= ONE;
      thresh_short_base_r <= ONE;
      thresh_long_base_r  <= '0;
    end else begin
      delta_base_r        <= delta_wide;
      short_base_r        <= delta_beat - delta_wide - ONE;
      even_base_r         <= delta_beat;
      long_base_r         <= delta_beat + delta_wide + ONE;
      thresh_short_base_r <= ONE - delta_beat + delta_wide;
      thresh_long_base_r  <= -delta_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Step set with the correction of the next step
  // ---------------------------------------------------------------------------
  // The set holds one correction until an advance consumes it, so that every
  // correction is applied once and the phase recurrence is a two-input add. A
  // correction that arrives while another still waits replaces it.
  pos_t delta_r;
  pos_t step_short_r;
  pos_t step_even_r;
  pos_t step_long_r;
  pos_t thresh_short_r;
  pos_t thresh_long_r;
  pos_t set_corr_r;
  pos_t set_corr_nxt;
  pos_t pend_corr_r;

  assign set_corr_nxt = i_advance ? pend_corr_r : set_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_corr_r <= '0;
      set_corr_r  <= '0;
    end else begin
      set_corr_r <= set_corr_nxt;
      if (i_corr_valid) pend_corr_r <= pos_t'(i_corr);
      else if (i_advance) pend_corr_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r        <= '0;
      step_short_r   <= -ONE;
      step_even_r    <= '0;
      step_long_r    <= ONE;
      thresh_short_r <= ONE;
      thresh_long_r  <= '0;
    end else begin
      delta_r        <= delta_base_r;
      step_short_r   <= short_base_r + set_corr_nxt;
      step_even_r    <= even_base_r + set_corr_nxt;
      step_long_r    <= long_base_r + set_corr_nxt;
      thresh_short_r <= thresh_short_base_r;
      thresh_long_r  <= thresh_long_base_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat phase recurrence
  // ---------------------------------------------------------------------------
  pos_t             pos_r;
  pos_t             pos_nxt;
  logic             short_beat;
  logic             long_beat;
  logic [CNT_W-1:0] count;
  logic             parity_r;

  assign short_beat = pos_r >= thresh_short_r;
  assign long_beat  = pos_r < thresh_long_r;

  always_comb begin
    if (short_beat) begin
      count   = CNT_W'(2 * P - 1);
      pos_nxt = pos_r + step_short_r;
    end else if (long_beat) begin
      count   = CNT_W'(2 * P + 1);
      pos_nxt = pos_r + step_long_r;
    end else begin
      count   = CNT_W'(2 * P);
      pos_nxt = pos_r + step_even_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r    <= '0;
      parity_r <= 1'b0;
    end else if (i_advance) begin
      pos_r    <= pos_nxt;
      parity_r <= parity_r ^ count[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-sample offsets, mu_m = frac(pos + m x delta), then the warp
  // ---------------------------------------------------------------------------
  logic  [LATENCY-1:0]            valid_r;
  logic  [        1:0][CNT_W-1:0] count_r;
  logic  [        1:0]            parity_pipe_r;
  logic  [        1:0]            late_r;
  pos_t                           beat_pos_r;
  prod_t [  OUT_N-1:0]            prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_advance};
    end
  end

  always_ff @(posedge i_clk) begin
    count_r[0]       <= count;
    count_r[1]       <= count_r[0];
    parity_pipe_r[0] <= parity_r;
    parity_pipe_r[1] <= parity_pipe_r[0];
    late_r[0]        <= pos_r[POS_W-1];
    late_r[1]        <= late_r[0];
    beat_pos_r       <= pos_r;
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      prod_r[m] <= PROD_W'(delta_r) * PROD_W'(m);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // bits below mu and above the basepoint
  pos_t [OUT_N-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_N-1:0][BIN_W-1:0] bin;

  // The bin adds the top mu bits alone and drops the carry from below, so it
  // is the true bin or the one before. The table is zero at both ends, which
  // keeps the warped mu inside [0, 1) for either.
  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      offset[m] = beat_pos_r + pos_t'(prod_r[m]);
      bin[m]    = beat_pos_r[FRAC_W-1-:BIN_W] + prod_r[m][FRAC_W-1-:BIN_W];
    end
  end

  logic [OUT_N-1:0][       1:0] base_r;
  logic [OUT_N-1:0][  MU_W-1:0] mu_r;
  logic [OUT_N-1:0][WARP_W-1:0] warp_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      base_r[m] <= offset[m][FRAC_W+1:FRAC_W];
      mu_r[m]   <= offset[m][FRAC_W-1-:MU_W];
      warp_r[m] <= WARP_EN ? MU_WARP[bin[m]] : '0;
    end
  end

  // Cubic interpolation misplaces the band edges, where the clock tone sits,
  // by up to 0.018 sample against mu. The warp moves mu so that the delay at a
  // quarter of the sample rate is exact. Builds below P = 64 take no warp,
  // because their loop is fast enough to follow that error itself.
  logic [OUT_N-1:0][MU_W:0] warped;
  logic [OUT_N-1:0]         outside;

  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      warped[m]  = (MU_W + 1)'(mu_r[m]) + (MU_W + 1)'($signed(warp_r[m]));
      outside[m] = warped[m][MU_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      o_base[m] <= base_r[m];
      o_mu[m]   <= warped[m][MU_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    o_count  <= count_r[1];
    o_parity <= parity_pipe_r[1];
    o_late   <= late_r[1];
  end

  assign o_valid = valid_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  localparam pos_t DELTA_LIM = pos_t'(1) <<< (FRAC_W - 3 - LOG_2P);

  a_delta_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    delta_r <= DELTA_LIM && delta_r >= -DELTA_LIM);
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pos_r >= -(ONE >>> 1) && pos_r < ONE + (ONE >>> 1));
  a_base_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_base[0] != 2'b10 && o_base[2*P] != 2'b10));
  a_last_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (int'(o_count) - 1 + int'($signed(
      o_base[o_count-1]
  )) <= 2 * P - 1));
  a_warp_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LATENCY-2] |-> outside == '0);
  a_next_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_count <= CNT_W'(2 * P)) |-> (int'(o_count) + int'($signed(
      o_base[o_count]
  )) >= 2 * P));

endmodule
