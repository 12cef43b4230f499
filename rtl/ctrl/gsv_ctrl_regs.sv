// =============================================================================
// gsv_ctrl_regs.sv : register file, status capture and interrupts
// =============================================================================

module gsv_ctrl_regs
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_tr_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_carrier_pkg::*;
  import gsv_back_pkg::*;
  import gsv_ctrl_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access, one cycle
    input  logic              i_valid,
    input  logic              i_write,
    input  logic  [REG_W-1:0] i_index,
    input  word_t             i_wdata,
    input  logic  [      3:0] i_strb,
    output word_t             o_rdata,
    output logic              o_err,

    // commit
    input  logic                     i_pending,
    input  logic                     i_seq_pending,
    input  logic                     i_gen_busy,
    input  logic                     i_gen_ready,
    input  logic                     i_in_flight,
    input  logic                     i_tag,
    input  logic                     i_tail_tag,
    input  param_set_t               i_active,
    input  logic signed [DISP_W-1:0] i_scan_disp,
    input  logic                     i_scan_valid,
    output param_set_t               o_stage,
    output logic                     o_commit,
    output logic                     o_soft_rst,
    output logic                     o_disp_sel,

    // sequencer and LOS
    input  seq_state_e                     i_seq_state,
    input  logic                           i_los,
    input  logic                           i_stage_met,
    input  logic        [        7:0]      i_retries,
    input  logic        [       15:0]      i_stage_blocks,
    output logic                           o_seq_en,
    output logic                           o_seq_hold,
    output logic                           o_skip_scan,
    output logic                           o_force,
    output logic        [        3:0]      o_force_state,
    output logic        [        6:0][7:0] o_timeout,
    output logic        [        7:0]      o_cma_blocks,
    output logic        [        7:0]      o_phase_blocks,
    output logic        [       15:0]      o_rde_thresh,
    output logic        [       15:0]      o_dd_thresh,
    output logic        [       15:0]      o_freq_tol,
    output logic signed [       15:0]      o_scan_step,
    output logic        [POWER_W-1:0]      o_los_thresh,
    output logic        [        7:0]      o_los_blocks,

    // unit controls as written
    output fe_ctrl_t          o_fe_ctrl,
    output logic              o_scan_en,
    output logic        [7:0] o_scan_blocks,
    output tr_ctrl_t          o_tr_ctrl,
    output adapt_ctrl_t       o_adapt_ctrl,
    output foe_ctrl_t         o_foe_ctrl,
    output cpe_ctrl_t         o_cpe_ctrl,
    output fs_ctrl_t          o_fs_ctrl,
    output out_ctrl_t         o_out_ctrl,
    output mon_ctrl_t         o_mon_ctrl,

    // unit status, pulse fields go to the interrupt sources instead
    /* verilator lint_off UNUSEDSIGNAL */
    input fe_status_t    i_fe_status,
    input cdc_status_t   i_cdc_status,
    input tr_status_t    i_tr_status,
    input adapt_status_t i_adapt_status,
    input foe_status_t   i_foe_status,
    input cpe_status_t   i_cpe_status,
    input fs_status_t    i_fs_status,
    input mon_status_t   i_mon_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // interrupts
    input  logic [IRQ_N-1:0] i_events,
    output logic             o_irq
);

  localparam int FFT_T = NFFT / (4 * P);

  // ---------------------------------------------------------------------------
  // Word indices
  // ---------------------------------------------------------------------------
  typedef logic [REG_W-1:0] index_t;

  localparam index_t I_ID = ID_OFS[REG_W+1:2];
  localparam index_t I_VERSION = VERSION_OFS[REG_W+1:2];
  localparam index_t I_CONFIG = CONFIG_OFS[REG_W+1:2];
  localparam index_t I_CTRL = CTRL_OFS[REG_W+1:2];
  localparam index_t I_PSET_CMD = PSET_CMD_OFS[REG_W+1:2];
  localparam index_t I_PSET_STATUS = PSET_STATUS_OFS[REG_W+1:2];
  localparam index_t I_SCAN_DISP = SCAN_DISP_OFS[REG_W+1:2];
  localparam index_t I_IRQ_STATUS = IRQ_STATUS_OFS[REG_W+1:2];
  localparam index_t I_IRQ_ENABLE = IRQ_ENABLE_OFS[REG_W+1:2];
  localparam index_t I_SEQ_CTRL = SEQ_CTRL_OFS[REG_W+1:2];
  localparam index_t I_SEQ_STATUS = SEQ_STATUS_OFS[REG_W+1:2];
  localparam index_t I_SEQ_TIMEOUT0 = SEQ_TIMEOUT0_OFS[REG_W+1:2];
  localparam index_t I_SEQ_TIMEOUT1 = SEQ_TIMEOUT1_OFS[REG_W+1:2];
  localparam index_t I_SEQ_ACQ = SEQ_ACQ_OFS[REG_W+1:2];
  localparam index_t I_SEQ_THRESH = SEQ_THRESH_OFS[REG_W+1:2];
  localparam index_t I_SEQ_FREQ_TOL = SEQ_FREQ_TOL_OFS[REG_W+1:2];
  localparam index_t I_SCAN_STEP = SCAN_STEP_OFS[REG_W+1:2];
  localparam index_t I_LOS_CFG = LOS_CFG_OFS[REG_W+1:2];
  localparam index_t I_STAGE = STAGE_OFS[REG_W+1:2];
  localparam index_t I_ACTIVE = ACTIVE_OFS[REG_W+1:2];
  localparam index_t I_FE_CTRL = FE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_CDC_CTRL = CDC_CTRL_OFS[REG_W+1:2];
  localparam index_t I_TR_CTRL = TR_CTRL_OFS[REG_W+1:2];
  localparam index_t I_ADAPT_CTRL = ADAPT_CTRL_OFS[REG_W+1:2];
  localparam index_t I_FOE_CTRL = FOE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_CPE_CTRL = CPE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_FS_CTRL = FS_CTRL_OFS[REG_W+1:2];
  localparam index_t I_OUT_CTRL = OUT_CTRL_OFS[REG_W+1:2];
  localparam index_t I_MON_CTRL = MON_CTRL_OFS[REG_W+1:2];
  localparam index_t I_FE_POWER = FE_POWER_OFS[REG_W+1:2];
  localparam index_t I_FE_GAIN = FE_GAIN_OFS[REG_W+1:2];
  localparam index_t I_CDC_STATUS = CDC_STATUS_OFS[REG_W+1:2];
  localparam index_t I_CDC_METRIC = CDC_METRIC_OFS[REG_W+1:2];
  localparam index_t I_TR_STATUS = TR_STATUS_OFS[REG_W+1:2];
  localparam index_t I_TR_DELTA = TR_DELTA_OFS[REG_W+1:2];
  localparam index_t I_ADAPT_STATUS = ADAPT_STATUS_OFS[REG_W+1:2];
  localparam index_t I_FOE_FREQ = FOE_FREQ_OFS[REG_W+1:2];
  localparam index_t I_CPE_STATUS = CPE_STATUS_OFS[REG_W+1:2];
  localparam index_t I_CPE_RADII = CPE_RADII_OFS[REG_W+1:2];
  localparam index_t I_FS_STATUS = FS_STATUS_OFS[REG_W+1:2];
  localparam index_t I_MON_BER_ERR = MON_BER_ERR_OFS[REG_W+1:2];
  localparam index_t I_MON_BER_BITS = MON_BER_BITS_OFS[REG_W+1:2];
  localparam index_t I_MON_EVM_SUM = MON_EVM_SUM_OFS[REG_W+1:2];
  localparam index_t I_MON_EVM_CNT = MON_EVM_CNT_OFS[REG_W+1:2];
  localparam index_t I_MON_NOISE = MON_NOISE_OFS[REG_W+1:2];
  localparam index_t I_MON_EVENTS = MON_EVENTS_OFS[REG_W+1:2];
  localparam index_t I_MON_HDR_LOSS = MON_HDR_LOSS_OFS[REG_W+1:2];
  localparam index_t I_MON_DROPS = MON_DROPS_OFS[REG_W+1:2];
  localparam index_t I_MON_SNAP = MON_SNAP_OFS[REG_W+1:2];

  // ---------------------------------------------------------------------------
  // Writable bits, pulse bits excluded
  // ---------------------------------------------------------------------------
  localparam word_t CTRL_MASK = 32'h0000_0003;
  localparam word_t IRQ_MASK = word_t'((1 << IRQ_N) - 1);
  localparam word_t SEQ_CTRL_MASK = 32'h0000_00F7;
  localparam word_t SEQ_TIMEOUT0_MASK = 32'hFFFF_FFFF;
  localparam word_t SEQ_TIMEOUT1_MASK = 32'h00FF_FFFF;
  localparam word_t SEQ_ACQ_MASK = 32'h0000_FFFF;
  localparam word_t SEQ_THRESH_MASK = 32'hFFFF_FFFF;
  localparam word_t HALF_MASK = 32'h0000_FFFF;
  localparam word_t LOS_CFG_MASK = 32'h00FF_FFFF;
  localparam word_t FE_CTRL_MASK = 32'h0000_FF0F;
  localparam word_t CDC_CTRL_MASK = 32'h0000_FF01;
  localparam word_t TR_CTRL_MASK = 32'hFFFF_0FF3;
  localparam word_t ADAPT_CTRL_MASK = 32'h00FF_FF1F;
  localparam word_t FOE_CTRL_MASK = 32'h0000_FFF3;
  localparam word_t CPE_CTRL_MASK = 32'h0000_FF07;
  localparam word_t FS_CTRL_MASK = 32'h0000_7FF3;
  localparam word_t OUT_CTRL_MASK = 32'h0000_00F1;
  localparam word_t MON_CTRL_MASK = 32'h0000_FF04;

  function automatic word_t merge(word_t old, word_t data, logic [3:0] strb, word_t mask);
    word_t lanes;
    lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & mask;
    return (old & ~lanes) | (data & lanes);
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  word_t                         ctrl_r;
  word_t                         irq_status_r;
  word_t                         irq_enable_r;
  word_t                         seq_ctrl_r;
  word_t                         seq_timeout0_r;
  word_t                         seq_timeout1_r;
  word_t                         seq_acq_r;
  word_t                         seq_thresh_r;
  word_t                         seq_freq_tol_r;
  word_t                         scan_step_r;
  word_t                         los_cfg_r;
  ps_words_t                     stage_r;
  word_t                         fe_ctrl_r;
  word_t                         cdc_ctrl_r;
  word_t                         tr_ctrl_r;
  word_t                         adapt_ctrl_r;
  word_t                         foe_ctrl_r;
  word_t                         cpe_ctrl_r;
  word_t                         fs_ctrl_r;
  word_t                         out_ctrl_r;
  word_t                         mon_ctrl_r;

  logic                          commit_r;
  logic                          force_r;
  logic                          freq_est_r;
  logic                          reinit_r;
  logic                          foe_first_r;
  logic                          latch_r;
  logic                          snap_arm_r;
  logic                          capture_r;
  logic                          irq_r;

  // ---------------------------------------------------------------------------
  // Decode and read
  // ---------------------------------------------------------------------------
  logic                          hit;
  logic                          read_only;
  logic                          staging;
  logic                          write;
  word_t                         rdata;
  ps_words_t                     active_words;
  ps_words_t                     stage_words;
  logic        [            3:0] ps_index;

  // captured status
  logic        [    POWER_W-1:0] power_x_r;
  logic        [    POWER_W-1:0] power_y_r;
  logic        [SCAN_ADDR_W-1:0] scan_peak_r;
  logic        [     SCAN_W-1:0] scan_metric_r;
  /* verilator lint_off UNUSEDSIGNAL */  // snapshot flags are read live
  mon_status_t                   mon_r;
  /* verilator lint_on UNUSEDSIGNAL */

  assign active_words = pack_set(i_active);
  assign stage_words  = pack_set(unpack_set(stage_r));
  assign ps_index     = i_index[3:0];

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    staging   = 1'b0;
    rdata     = '0;

    if ((i_index >= I_STAGE) && (i_index < I_STAGE + index_t'(PS_WORDS))) begin
      staging = 1'b1;
      for (int k = 0; k < PS_WORDS; k++) begin
        if (ps_index == 4'(k)) rdata = stage_words[k];
      end
    end else if ((i_index >= I_ACTIVE) && (i_index < I_ACTIVE + index_t'(PS_WORDS))) begin
      read_only = 1'b1;
      for (int k = 0; k < PS_WORDS; k++) begin
        if (ps_index == 4'(k)) rdata = active_words[k];
      end
    end else begin
      case (i_index)
        I_ID: begin
          read_only = 1'b1;
          rdata     = ID_VALUE;
        end
        I_VERSION: begin
          read_only = 1'b1;
          rdata     = VERSION_VALUE;
        end
        I_CONFIG: begin
          read_only = 1'b1;
          rdata     = {8'd0, 8'(FFT_T), 16'(P)};
        end
        I_CTRL:         rdata = ctrl_r;
        I_PSET_CMD:     rdata = '0;
        I_PSET_STATUS: begin
          read_only               = 1'b1;
          rdata[PSET_PENDING]     = i_pending;
          rdata[PSET_SEQ_PENDING] = i_seq_pending;
          rdata[PSET_GEN_BUSY]    = i_gen_busy;
          rdata[PSET_GEN_READY]   = i_gen_ready;
          rdata[PSET_IN_FLIGHT]   = i_in_flight;
          rdata[PSET_TAG]         = i_tag;
          rdata[PSET_TAIL_TAG]    = i_tail_tag;
        end
        I_SCAN_DISP: begin
          read_only = 1'b1;
          rdata     = {i_scan_valid, {(31 - DISP_W) {i_scan_disp[DISP_W-1]}}, i_scan_disp};
        end
        I_IRQ_STATUS:   rdata = irq_status_r;
        I_IRQ_ENABLE:   rdata = irq_enable_r;
        I_SEQ_CTRL:     rdata = seq_ctrl_r;
        I_SEQ_STATUS: begin
          read_only = 1'b1;
          rdata     = {i_stage_blocks, i_retries, 2'd0, i_stage_met, i_los, i_seq_state};
        end
        I_SEQ_TIMEOUT0: rdata = seq_timeout0_r;
        I_SEQ_TIMEOUT1: rdata = seq_timeout1_r;
        I_SEQ_ACQ:      rdata = seq_acq_r;
        I_SEQ_THRESH:   rdata = seq_thresh_r;
        I_SEQ_FREQ_TOL: rdata = seq_freq_tol_r;
        I_SCAN_STEP:    rdata = scan_step_r;
        I_LOS_CFG:      rdata = los_cfg_r;
        I_FE_CTRL:      rdata = fe_ctrl_r;
        I_CDC_CTRL:     rdata = cdc_ctrl_r;
        I_TR_CTRL:      rdata = tr_ctrl_r;
        I_ADAPT_CTRL:   rdata = adapt_ctrl_r;
        I_FOE_CTRL:     rdata = foe_ctrl_r;
        I_CPE_CTRL:     rdata = cpe_ctrl_r;
        I_FS_CTRL:      rdata = fs_ctrl_r;
        I_OUT_CTRL:     rdata = out_ctrl_r;
        I_MON_CTRL:     rdata = mon_ctrl_r;
        default: begin
          read_only = 1'b1;
          case (i_index)
            I_FE_POWER:     rdata = {power_y_r, power_x_r};
            I_FE_GAIN:      rdata = {i_fe_status.agc_gain_y, i_fe_status.agc_gain_x};
            I_CDC_STATUS:   rdata = {7'd0, scan_peak_r, 15'd0, i_cdc_status.gen_busy};
            I_CDC_METRIC:   rdata = scan_metric_r;
            I_TR_STATUS:    rdata = {16'd0, i_tr_status.fill, 7'd0, i_tr_status.locked};
            I_TR_DELTA:     rdata = word_t'(signed'(i_tr_status.delta));
            I_ADAPT_STATUS: begin
              rdata = {
                i_adapt_status.error_power,
                11'd0,
                i_adapt_status.center_limit,
                i_adapt_status.offset
              };
            end
            I_FOE_FREQ:     rdata = i_foe_status.freq;
            I_CPE_STATUS: begin
              rdata = {
                4'd0, i_cpe_status.thresh, 14'd0, i_cpe_status.collapse, i_cpe_status.radii_valid
              };
            end
            I_CPE_RADII: begin
              rdata = {4'd0, i_cpe_status.radius_out, 4'd0, i_cpe_status.radius_in};
            end
            I_FS_STATUS: begin
              rdata = {
                24'd0,
                i_fs_status.quadrant_y,
                i_fs_status.quadrant_x,
                2'd0,
                i_fs_status.swap,
                i_fs_status.locked
              };
            end
            I_MON_BER_ERR:  rdata = mon_r.ber_errors;
            I_MON_BER_BITS: rdata = mon_r.ber_bits;
            I_MON_EVM_SUM:  rdata = mon_r.evm_sum;
            I_MON_EVM_CNT:  rdata = mon_r.evm_count;
            I_MON_NOISE:    rdata = {mon_r.inv_var, mon_r.noise_var};
            I_MON_EVENTS:   rdata = {mon_r.sing, mon_r.slips};
            I_MON_HDR_LOSS: rdata = {16'd0, mon_r.hdr_loss};
            I_MON_DROPS:    rdata = mon_r.drops;
            I_MON_SNAP:     rdata = {31'd0, i_mon_status.snap_busy};
            default: begin
              hit   = 1'b0;
              rdata = '0;
            end
          endcase
        end
      endcase
    end
  end

  assign o_err   = !hit || (i_write && (read_only || (staging && i_pending)));
  assign o_rdata = rdata;
  assign write   = i_valid && i_write && !o_err;

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r         <= CTRL_RESET;
      irq_enable_r   <= IRQ_ENABLE_RESET;
      seq_ctrl_r     <= SEQ_CTRL_RESET;
      seq_timeout0_r <= SEQ_TIMEOUT0_RESET;
      seq_timeout1_r <= SEQ_TIMEOUT1_RESET;
      seq_acq_r      <= SEQ_ACQ_RESET;
      seq_thresh_r   <= SEQ_THRESH_RESET;
      seq_freq_tol_r <= SEQ_FREQ_TOL_RESET;
      scan_step_r    <= SCAN_STEP_RESET;
      los_cfg_r      <= LOS_CFG_RESET;
      stage_r        <= PS_RESET;
      fe_ctrl_r      <= FE_CTRL_RESET;
      cdc_ctrl_r     <= CDC_CTRL_RESET;
      tr_ctrl_r      <= TR_CTRL_RESET;
      adapt_ctrl_r   <= ADAPT_CTRL_RESET;
      foe_ctrl_r     <= FOE_CTRL_RESET;
      cpe_ctrl_r     <= CPE_CTRL_RESET;
      fs_ctrl_r      <= FS_CTRL_RESET;
      out_ctrl_r     <= OUT_CTRL_RESET;
      mon_ctrl_r     <= MON_CTRL_RESET;
    end else if (write) begin
      for (int k = 0; k < PS_WORDS; k++) begin
        if (staging && (ps_index == 4'(k))) begin
          stage_r[k] <= merge(stage_r[k], i_wdata, i_strb, PS_MASK[k]);
        end
      end
      case (i_index)
        I_CTRL: ctrl_r <= merge(ctrl_r, i_wdata, i_strb, CTRL_MASK);
        I_IRQ_ENABLE: irq_enable_r <= merge(irq_enable_r, i_wdata, i_strb, IRQ_MASK);
        I_SEQ_CTRL: seq_ctrl_r <= merge(seq_ctrl_r, i_wdata, i_strb, SEQ_CTRL_MASK);
        I_SEQ_TIMEOUT0: seq_timeout0_r <= merge(seq_timeout0_r, i_wdata, i_strb, SEQ_TIMEOUT0_MASK);
        I_SEQ_TIMEOUT1: seq_timeout1_r <= merge(seq_timeout1_r, i_wdata, i_strb, SEQ_TIMEOUT1_MASK);
        I_SEQ_ACQ: seq_acq_r <= merge(seq_acq_r, i_wdata, i_strb, SEQ_ACQ_MASK);
        I_SEQ_THRESH: seq_thresh_r <= merge(seq_thresh_r, i_wdata, i_strb, SEQ_THRESH_MASK);
        I_SEQ_FREQ_TOL: seq_freq_tol_r <= merge(seq_freq_tol_r, i_wdata, i_strb, HALF_MASK);
        I_SCAN_STEP: scan_step_r <= merge(scan_step_r, i_wdata, i_strb, HALF_MASK);
        I_LOS_CFG: los_cfg_r <= merge(los_cfg_r, i_wdata, i_strb, LOS_CFG_MASK);
        I_FE_CTRL: fe_ctrl_r <= merge(fe_ctrl_r, i_wdata, i_strb, FE_CTRL_MASK);
        I_CDC_CTRL: cdc_ctrl_r <= merge(cdc_ctrl_r, i_wdata, i_strb, CDC_CTRL_MASK);
        I_TR_CTRL: tr_ctrl_r <= merge(tr_ctrl_r, i_wdata, i_strb, TR_CTRL_MASK);
        I_ADAPT_CTRL: adapt_ctrl_r <= merge(adapt_ctrl_r, i_wdata, i_strb, ADAPT_CTRL_MASK);
        I_FOE_CTRL: foe_ctrl_r <= merge(foe_ctrl_r, i_wdata, i_strb, FOE_CTRL_MASK);
        I_CPE_CTRL: cpe_ctrl_r <= merge(cpe_ctrl_r, i_wdata, i_strb, CPE_CTRL_MASK);
        I_FS_CTRL: fs_ctrl_r <= merge(fs_ctrl_r, i_wdata, i_strb, FS_CTRL_MASK);
        I_OUT_CTRL: out_ctrl_r <= merge(out_ctrl_r, i_wdata, i_strb, OUT_CTRL_MASK);
        I_MON_CTRL: mon_ctrl_r <= merge(mon_ctrl_r, i_wdata, i_strb, MON_CTRL_MASK);
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse fields
  // ---------------------------------------------------------------------------
  function automatic logic pulse(logic [REG_W-1:0] index, int bit_index);
    return write && (i_index == index) && i_strb[bit_index/8] && i_wdata[bit_index];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r    <= 1'b0;
      force_r     <= 1'b0;
      freq_est_r  <= 1'b0;
      reinit_r    <= 1'b0;
      foe_first_r <= 1'b0;
      latch_r     <= 1'b0;
      snap_arm_r  <= 1'b0;
      capture_r   <= 1'b0;
    end else begin
      commit_r    <= pulse(I_PSET_CMD, PSET_COMMIT);
      force_r     <= pulse(I_SEQ_CTRL, SEQ_FORCE);
      freq_est_r  <= pulse(I_TR_CTRL, 2);
      reinit_r    <= pulse(I_ADAPT_CTRL, 5);
      foe_first_r <= pulse(I_FOE_CTRL, 2);
      latch_r     <= pulse(I_MON_CTRL, 0);
      snap_arm_r  <= pulse(I_MON_CTRL, 1);
      capture_r   <= latch_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Captured status
  // ---------------------------------------------------------------------------
  // Counters are taken one cycle after the latch pulse, so the set is coherent
  // whether the monitors present live or latched counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_x_r     <= '0;
      power_y_r     <= '0;
      scan_peak_r   <= '0;
      scan_metric_r <= '0;
      mon_r         <= '0;
    end else begin
      if (i_fe_status.power_valid) begin
        power_x_r <= i_fe_status.power_x;
        power_y_r <= i_fe_status.power_y;
      end
      if (i_cdc_status.scan_done) begin
        scan_peak_r   <= i_cdc_status.scan_peak;
        scan_metric_r <= i_cdc_status.scan_peak_metric;
      end
      if (capture_r) begin
        mon_r <= i_mon_status;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  word_t irq_status_nxt;
  word_t irq_enable_nxt;
  word_t irq_clear;

  always_comb begin
    irq_clear = '0;
    if (write && (i_index == I_IRQ_STATUS)) begin
      irq_clear = merge('0, i_wdata, i_strb, IRQ_MASK);
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | word_t'(i_events);
    irq_enable_nxt = irq_enable_r;
    if (write && (i_index == I_IRQ_ENABLE)) begin
      irq_enable_nxt = merge(irq_enable_r, i_wdata, i_strb, IRQ_MASK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_stage = unpack_set(stage_r);
  assign o_commit = commit_r;
  assign o_soft_rst = ctrl_r[CTRL_SOFT_RST];
  assign o_disp_sel = ctrl_r[CTRL_DISP_SEL];

  assign o_seq_en = seq_ctrl_r[SEQ_EN];
  assign o_seq_hold = seq_ctrl_r[SEQ_HOLD];
  assign o_skip_scan = seq_ctrl_r[SEQ_SKIP_SCAN];
  assign o_force = force_r;
  assign o_force_state = seq_ctrl_r[SEQ_FORCE_STATE+:4];
  assign o_timeout = {seq_timeout1_r[23:0], seq_timeout0_r};
  assign o_cma_blocks = seq_acq_r[7:0];
  assign o_phase_blocks = seq_acq_r[15:8];
  assign o_rde_thresh = seq_thresh_r[15:0];
  assign o_dd_thresh = seq_thresh_r[31:16];
  assign o_freq_tol = seq_freq_tol_r[15:0];
  assign o_scan_step = scan_step_r[15:0];
  assign o_los_thresh = los_cfg_r[15:0];
  assign o_los_blocks = los_cfg_r[23:16];

  assign o_fe_ctrl = '{
          hold: fe_ctrl_r[0],
          dc_en: fe_ctrl_r[1],
          gsop_en: fe_ctrl_r[2],
          agc_en: fe_ctrl_r[3],
          gsop_shift: fe_ctrl_r[11:8],
          agc_shift: fe_ctrl_r[15:12]
      };

  assign o_scan_en = cdc_ctrl_r[0];
  assign o_scan_blocks = cdc_ctrl_r[15:8];

  assign o_tr_ctrl = '{
          hold: tr_ctrl_r[0],
          loop_en: tr_ctrl_r[1],
          freq_est: freq_est_r,
          kp_shift: tr_ctrl_r[7:4],
          ki_shift: tr_ctrl_r[11:8],
          freq_blocks: tr_ctrl_r[23:16],
          ted_gain: tr_ctrl_r[31:24]
      };

  assign o_adapt_ctrl = '{
          mode: adapt_mode_e'(adapt_ctrl_r[1:0]),
          hold: adapt_ctrl_r[2],
          step_shift: adapt_ctrl_r[11:8],
          acc_beats: adapt_ctrl_r[23:16],
          center_en: adapt_ctrl_r[3],
          sing_en: adapt_ctrl_r[4],
          sing_shift: adapt_ctrl_r[15:12],
          reinit: reinit_r
      };

  assign o_foe_ctrl = '{
          en: foe_ctrl_r[0],
          hold: foe_ctrl_r[1],
          first: foe_first_r,
          shift: foe_ctrl_r[7:4],
          beats: foe_ctrl_r[15:8]
      };

  assign o_cpe_ctrl = '{
          en: cpe_ctrl_r[0],
          hold: cpe_ctrl_r[1],
          tracker_en: cpe_ctrl_r[2],
          recover_blocks: cpe_ctrl_r[15:8]
      };

  assign o_fs_ctrl = '{
          en: fs_ctrl_r[0],
          hdr_thresh: fs_ctrl_r[14:8],
          miss_max: fs_ctrl_r[7:4],
          repair_en: fs_ctrl_r[1]
      };

  assign o_out_ctrl = '{en: out_ctrl_r[0], fifo_depth: out_ctrl_r[7:4]};

  assign o_mon_ctrl = '{
          latch: latch_r,
          snap_arm: snap_arm_r,
          snap_point: mon_ctrl_r[2],
          snap_decim: mon_ctrl_r[15:8]
      };

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_staging_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pending |=> $stable(
      stage_r
  ) || $past(
      !i_pending
  ));

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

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
