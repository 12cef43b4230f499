// =============================================================================
// gsv_mon.sv : monitors, pilot statistics, counters and snapshot
// =============================================================================

module gsv_mon
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  sb_t                                   i_sb,
    input  logic        [ $clog2(P + 2)-1:0]      i_count,
    input  sym_t        [               P:0]      i_x,
    input  sym_t        [               P:0]      i_y,
    input  slot_kind_e  [               P:0]      i_kind,
    input  logic        [               P:0][1:0] i_ref_x,
    input  logic        [               P:0][1:0] i_ref_y,
    input  logic        [      RADIUS_W-1:0]      i_radius_in,
    input  logic        [      RADIUS_W-1:0]      i_radius_out,
    input  param_bank_t                           i_bank,
    input  sb_t                                   i_mimo_sb,
    input  logic        [ $clog2(P + 2)-1:0]      i_mimo_count,
    input  sym_t        [               P:0]      i_mimo_x,
    input  sym_t        [               P:0]      i_mimo_y,
    input  sb_t                                   i_cpe_sb,
    input  logic        [ $clog2(P + 2)-1:0]      i_cpe_count,
    input  sym_t        [               P:0]      i_cpe_x,
    input  sym_t        [               P:0]      i_cpe_y,
    input  logic                                  i_step_event,
    input  logic                                  i_slip_detect,
    input  logic                                  i_slip_repair,
    input  logic                                  i_slip_unrepaired,
    input  logic                                  i_sing,
    input  logic                                  i_hdr_lost,
    input  logic                                  i_drop,
    input  logic        [         NCO_W-1:0]      i_nco_freq,
    output logic        [MON_TAP_ADDR_W-1:0]      o_tap_raddr,
    input  tap_t                                  i_tap_rdata,
    input  mon_ctrl_t                             i_ctrl,
    output mon_status_t                           o_status,
    input  logic                                  i_snap_req,
    input  logic        [   SNAP_ADDR_W-1:0]      i_snap_addr,
    output logic                                  o_snap_ack,
    output logic                                  o_snap_err,
    output logic        [              31:0]      o_snap_rdata
);

  localparam int PILOTS_W = $clog2(2 * P + 3);
  localparam int ERRORS_W = $clog2(4 * P + 5);
  localparam int WINDOW = 1024;
  localparam int WINDOW_SHIFT = $clog2(WINDOW);
  localparam int WINDOW_FIRST = 256;
  localparam int WINDOW_FIRST_SHIFT = $clog2(WINDOW_FIRST);
  localparam int BLIND_TERMS = mon_blind_terms(P);
  localparam int BLIND_GROUPS = BLIND_TERMS / 4;
  localparam int BLIND_BEATS = MON_BLIND_SPAN / P;
  localparam int BLIND_BEATS_W = $clog2(BLIND_BEATS);
  localparam int BLIND_SHIFT = $clog2(BLIND_BEATS * BLIND_TERMS);
  localparam int NOISE_ACC_W = 32;
  localparam int N0_W = 24;

  // ---------------------------------------------------------------------------
  // Pilot statistics per beat
  // ---------------------------------------------------------------------------
  logic beat_valid;
  logic [PILOTS_W-1:0] beat_pilots;
  logic [ERRORS_W-1:0] beat_errors;
  logic [31:0] beat_noise_sum;
  logic [31:0] beat_evm_sum;

  gsv_mon_pilot #(
      .P(P)
  ) u_pilot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_sb.valid),
      .i_count     (i_count),
      .i_x         (i_x),
      .i_y         (i_y),
      .i_kind      (i_kind),
      .i_ref_x     (i_ref_x),
      .i_ref_y     (i_ref_y),
      .i_radius_out(i_radius_out),
      .o_valid     (beat_valid),
      .o_pilots    (beat_pilots),
      .o_errors    (beat_errors),
      .o_err_sum   (beat_noise_sum),
      .o_evm_sum   (beat_evm_sum)
  );

  // ---------------------------------------------------------------------------
  // Running counters, modulo their width
  // ---------------------------------------------------------------------------
  logic [31:0] ber_errors_r;
  logic [31:0] ber_bits_r;
  logic [31:0] evm_sum_r;
  logic [31:0] evm_count_r;
  logic [15:0] slips_r;
  logic [15:0] sing_r;
  logic [15:0] hdr_loss_r;
  logic [31:0] drops_r;
  logic [15:0] steps_r;
  logic [15:0] slip_detect_r;
  logic [15:0] slip_unrepaired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ber_errors_r      <= '0;
      ber_bits_r        <= '0;
      evm_sum_r         <= '0;
      evm_count_r       <= '0;
      slips_r           <= '0;
      sing_r            <= '0;
      hdr_loss_r        <= '0;
      drops_r           <= '0;
      steps_r           <= '0;
      slip_detect_r     <= '0;
      slip_unrepaired_r <= '0;
    end else begin
      if (beat_valid) begin
        ber_errors_r <= ber_errors_r + 32'(beat_errors);
        ber_bits_r   <= ber_bits_r + 32'({beat_pilots, 1'b0});
        evm_sum_r    <= evm_sum_r + beat_evm_sum;
        evm_count_r  <= evm_count_r + 32'(beat_pilots);
      end
      slips_r           <= slips_r + 16'(i_slip_repair);
      sing_r            <= sing_r + 16'(i_sing);
      hdr_loss_r        <= hdr_loss_r + 16'(i_hdr_lost);
      drops_r           <= drops_r + 32'(i_drop);
      steps_r           <= steps_r + 16'(i_step_event);
      slip_detect_r     <= slip_detect_r + 16'(i_slip_detect);
      slip_unrepaired_r <= slip_unrepaired_r + 16'(i_slip_unrepaired);
    end
  end

  // ---------------------------------------------------------------------------
  // Blind noise power from the first two slots of every group of 16
  // ---------------------------------------------------------------------------
  logic blind_valid;
  logic [MON_BLIND_SUM_W-1:0] blind_sum;
  sym_t [BLIND_TERMS-1:0] blind_sym;

  always_comb begin
    for (int g = 0; g < BLIND_GROUPS; g++) begin
      blind_sym[4*g]   = i_x[MON_BLIND_GROUP*g];
      blind_sym[4*g+1] = i_x[MON_BLIND_GROUP*g+1];
      blind_sym[4*g+2] = i_y[MON_BLIND_GROUP*g];
      blind_sym[4*g+3] = i_y[MON_BLIND_GROUP*g+1];
    end
  end

  gsv_mon_blind #(
      .TERMS(BLIND_TERMS)
  ) u_blind (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_sb.valid),
      .i_sym       (blind_sym),
      .i_radius_in (i_radius_in),
      .i_radius_out(i_radius_out),
      .i_qpsk      (i_bank[i_sb.set].qpsk),
      .o_valid     (blind_valid),
      .o_sum       (blind_sum)
  );

  // ---------------------------------------------------------------------------
  // Pilot windows, a short first one after reset or loss of frame lock
  // ---------------------------------------------------------------------------
  logic pilot_ok_r;
  logic [NOISE_ACC_W-1:0] pilot_acc_r;
  logic [15:0] pilot_count_r;
  logic [NOISE_ACC_W-1:0] pilot_acc_nxt;
  logic [15:0] pilot_count_nxt;
  logic pilot_end;
  logic pilot_done_r;
  logic pilot_short_r;
  logic [NOISE_ACC_W-1:0] pilot_sum_r;

  assign pilot_acc_nxt = pilot_acc_r + beat_noise_sum;
  assign pilot_count_nxt = pilot_count_r + 16'(beat_pilots);
  assign pilot_end = beat_valid && !i_hdr_lost &&
      (pilot_count_nxt >= (pilot_ok_r ? 16'(WINDOW) : 16'(WINDOW_FIRST)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_ok_r    <= 1'b0;
      pilot_acc_r   <= '0;
      pilot_count_r <= '0;
      pilot_done_r  <= 1'b0;
      pilot_short_r <= 1'b0;
      pilot_sum_r   <= '0;
    end else begin
      pilot_done_r <= pilot_end;
      if (i_hdr_lost) begin
        pilot_ok_r    <= 1'b0;
        pilot_acc_r   <= '0;
        pilot_count_r <= '0;
      end else if (pilot_end) begin
        pilot_ok_r    <= 1'b1;
        pilot_acc_r   <= '0;
        pilot_count_r <= '0;
        pilot_sum_r   <= pilot_acc_nxt;
        pilot_short_r <= !pilot_ok_r;
      end else if (beat_valid) begin
        pilot_acc_r   <= pilot_acc_nxt;
        pilot_count_r <= pilot_count_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blind windows of 4,096 symbols per polarization
  // ---------------------------------------------------------------------------
  logic [NOISE_ACC_W-1:0] blind_acc_r;
  logic [BLIND_BEATS_W-1:0] blind_beats_r;
  logic blind_end;
  logic blind_done_r;
  logic [NOISE_ACC_W-1:0] blind_total_r;

  assign blind_end = blind_valid && (blind_beats_r == BLIND_BEATS_W'(BLIND_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blind_acc_r   <= '0;
      blind_beats_r <= '0;
      blind_done_r  <= 1'b0;
      blind_total_r <= '0;
    end else begin
      blind_done_r <= blind_end;
      if (blind_valid) begin
        blind_acc_r   <= blind_end ? '0 : blind_acc_r + NOISE_ACC_W'(blind_sum);
        blind_beats_r <= blind_beats_r + 1'b1;
      end
      if (blind_end) blind_total_r <= blind_acc_r + NOISE_ACC_W'(blind_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // N0 from the window that closed, saturated
  // ---------------------------------------------------------------------------
  // Every term carries d / 64, so a window of 2^k symbols gives its mean by a
  // shift of k - 6.
  logic [NOISE_ACC_W-1:0] mean;
  logic load_n0;
  logic [N0_W-1:0] n0_r;
  logic n0_pending_r;
  logic [15:0] noise_var_r;

  always_comb begin
    if (pilot_done_r)
      mean = pilot_sum_r >> (pilot_short_r ? WINDOW_FIRST_SHIFT - 6 : WINDOW_SHIFT - 6);
    else mean = blind_total_r >> (BLIND_SHIFT - 6);
  end

  assign load_n0 = pilot_done_r || (blind_done_r && !pilot_ok_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n0_r        <= '0;
      noise_var_r <= '0;
    end else if (load_n0) begin
      n0_r        <= (mean[NOISE_ACC_W-1:N0_W] != '0) ? '1 : N0_W'(mean);
      noise_var_r <= (mean[NOISE_ACC_W-1:18] != '0) ? '1 : 16'(mean >> 2);
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal for the demapper, V = round(2^24 / N0)
  // ---------------------------------------------------------------------------
  logic recip_busy;
  logic recip_done;
  logic [15:0] recip;
  logic recip_start;
  logic [15:0] inv_var_r;

  assign recip_start = n0_pending_r && !recip_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) n0_pending_r <= 1'b0;
    else if (load_n0) n0_pending_r <= 1'b1;
    else if (recip_start) n0_pending_r <= 1'b0;
  end

  gsv_mon_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(recip_start),
      .i_value(n0_r),
      .o_busy (recip_busy),
      .o_done (recip_done),
      .o_recip(recip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inv_var_r <= '0;
    else if (recip_done) inv_var_r <= recip;
  end

  // ---------------------------------------------------------------------------
  // Estimates, started and published at block starts
  // ---------------------------------------------------------------------------
  logic taps_busy;
  logic taps_done;
  logic est_done;
  logic taps_valid;
  logic [15:0] taps_dgd;
  logic signed [15:0] taps_residual;
  logic est_busy;
  logic signed [31:0] est_freq;
  logic signed [15:0] est_snr;

  gsv_mon_taps u_taps (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_sb.blk_start && !taps_busy),
      .o_tap_raddr(o_tap_raddr),
      .i_tap_rdata(i_tap_rdata),
      .o_busy     (taps_busy),
      .o_done     (taps_done),
      .o_valid    (taps_valid),
      .o_dgd      (taps_dgd),
      .o_residual (taps_residual)
  );

  gsv_mon_est u_est (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_sb.blk_start && !est_busy),
      .i_freq      (i_nco_freq),
      .i_noise     (n0_r),
      .i_radius_in (i_radius_in),
      .i_radius_out(i_radius_out),
      .i_qpsk      (i_bank[i_sb.set].qpsk),
      .o_busy      (est_busy),
      .o_done      (est_done),
      .o_freq_khz  (est_freq),
      .o_snr       (est_snr)
  );

  logic signed [31:0] freq_khz_r;
  logic signed [15:0] snr_r;
  logic [15:0] dgd_r;
  logic signed [15:0] residual_r;
  logic signed [31:0] disp_r;
  logic taps_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_khz_r   <= '0;
      snr_r        <= '0;
      dgd_r        <= '0;
      residual_r   <= '0;
      disp_r       <= '0;
      taps_valid_r <= 1'b0;
    end else if (i_sb.blk_start) begin
      freq_khz_r   <= est_freq;
      snr_r        <= est_snr;
      dgd_r        <= taps_dgd;
      residual_r   <= taps_residual;
      disp_r       <= 32'(i_bank[i_sb.set].disp) + 32'(taps_residual);
      taps_valid_r <= taps_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  logic snap_busy;
  logic snap_done;

  gsv_mon_snap #(
      .P(P)
  ) u_snap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_arm       (i_ctrl.snap_arm),
      .i_point     (i_ctrl.snap_point),
      .i_decim     (i_ctrl.snap_decim),
      .i_mimo_valid(i_mimo_sb.valid),
      .i_mimo_x    (i_mimo_x),
      .i_mimo_y    (i_mimo_y),
      .i_cpe_valid (i_cpe_sb.valid),
      .i_cpe_x     (i_cpe_x),
      .i_cpe_y     (i_cpe_y),
      .i_snap_req  (i_snap_req),
      .i_snap_addr (i_snap_addr),
      .o_snap_ack  (o_snap_ack),
      .o_snap_err  (o_snap_err),
      .o_snap_rdata(o_snap_rdata),
      .o_busy      (snap_busy),
      .o_done      (snap_done)
  );

  // ---------------------------------------------------------------------------
  // Latched counter set
  // ---------------------------------------------------------------------------
  mon_status_t latched_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latched_r <= '0;
    end else if (i_ctrl.latch) begin
      latched_r.ber_errors      <= ber_errors_r;
      latched_r.ber_bits        <= ber_bits_r;
      latched_r.evm_sum         <= evm_sum_r;
      latched_r.evm_count       <= evm_count_r;
      latched_r.slips           <= slips_r;
      latched_r.sing            <= sing_r;
      latched_r.hdr_loss        <= hdr_loss_r;
      latched_r.drops           <= drops_r;
      latched_r.steps           <= steps_r;
      latched_r.slip_detect     <= slip_detect_r;
      latched_r.slip_unrepaired <= slip_unrepaired_r;
    end
  end

  always_comb begin
    o_status            = latched_r;
    o_status.noise_var  = noise_var_r;
    o_status.inv_var    = inv_var_r;
    o_status.snap_busy  = snap_busy;
    o_status.snap_done  = snap_done;
    o_status.freq_khz   = freq_khz_r;
    o_status.snr        = snr_r;
    o_status.dgd        = dgd_r;
    o_status.residual   = residual_r;
    o_status.disp       = disp_r;
    o_status.taps_valid = taps_valid_r;
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // The snapshot reads slots below P - 1 only, so its counts go unused. Only
  // the mode and dispersion of the bank are read, and the estimates are
  // published at block starts whatever the engines' done pulses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_bank, i_mimo_count, i_cpe_count, taps_done, est_done,
                    i_mimo_sb.blk_start, i_mimo_sb.set, i_cpe_sb.blk_start, i_cpe_sb.set};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_status.snap_busy, o_status.snap_done, o_snap_ack}
  ));
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_count_r < 16'(WINDOW));
  a_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_done_r |-> pilot_ok_r);
  a_blind_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blind_done_r |-> blind_beats_r == '0);
  a_blind_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blind_valid |-> 33'(blind_acc_r) + 33'(blind_sum) < 33'(1) << NOISE_ACC_W);

  if (BLIND_BEATS * P != MON_BLIND_SPAN || BLIND_BEATS < 2) begin : g_blind_beats
    $error("P must divide the blind window into at least two beats");
  end

endmodule
