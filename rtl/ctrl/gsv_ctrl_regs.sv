// =============================================================================
// gsv_ctrl_regs.sv : register storage and write decode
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
    input  logic                            i_pending,
    input  logic                            i_seq_pending,
    input  logic                            i_gen_busy,
    input  logic                            i_gen_ready,
    input  logic                            i_in_flight,
    input  logic                            i_ramp,
    input  logic                            i_tag,
    input  logic                            i_tail_tag,
    input  param_set_t                      i_active,
    input  logic signed [       DISP_W-1:0] i_scan_disp,
    input  logic                            i_scan_valid,
    output param_set_t                      o_stage,
    output logic                            o_commit,
    output logic                            o_soft_rst,
    output logic                            o_disp_sel,
    output logic        [  RAMP_STEP_W-1:0] o_ramp_step,
    output logic        [RAMP_BLOCKS_W-1:0] o_ramp_blocks,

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
    output logic        [        7:0]      o_rde_updates,
    output logic        [        7:0]      o_dd_updates,
    output logic        [       23:0]      o_freq_tol,
    output logic        [        7:0]      o_freq_blocks,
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

  // The P = 16 build has four error slots in 16 symbols and a CMA step twice the size.
  localparam word_t ADAPT_STEP_RESET = (P > 16) ? ADAPT_STEP_RESET_P128 : ADAPT_STEP_RESET_P16;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  word_t                         ctrl_r;
  word_t                         irq_enable_r;
  word_t                         seq_ctrl_r;
  word_t                         seq_timeout0_r;
  word_t                         seq_timeout1_r;
  word_t                         seq_acq_r;
  word_t                         seq_thresh_r;
  word_t                         seq_freq_tol_r;
  word_t                         scan_step_r;
  word_t                         los_cfg_r;
  word_t                         seq_crit_r;
  word_t                         cd_ramp_r;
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
  word_t                         adapt_step_r;

  logic                          commit_r;
  logic                          force_r;
  logic                          freq_est_r;
  logic                          reinit_r;
  logic                          foe_first_r;
  logic                          latch_r;
  logic                          snap_arm_r;

  word_t                         irq_status;
  word_t                         irq_clear;
  word_t                         irq_enable_nxt;
  reg_words_t                    words;

  // ---------------------------------------------------------------------------
  // Read multiplexer and status capture
  // ---------------------------------------------------------------------------
  logic                          hit;
  logic                          read_only;
  logic                          staging;
  logic                          write;
  logic        [            3:0] ps_index;

  logic        [    POWER_W-1:0] power_x;
  logic        [    POWER_W-1:0] power_y;
  logic        [SCAN_ADDR_W-1:0] scan_peak;
  logic        [     SCAN_W-1:0] scan_metric;
  mon_status_t                   mon_latched;

  assign words = '{
          ctrl: ctrl_r,
          irq_status: irq_status,
          irq_enable: irq_enable_r,
          seq_ctrl: seq_ctrl_r,
          seq_timeout0: seq_timeout0_r,
          seq_timeout1: seq_timeout1_r,
          seq_acq: seq_acq_r,
          seq_thresh: seq_thresh_r,
          seq_freq_tol: seq_freq_tol_r,
          scan_step: scan_step_r,
          los_cfg: los_cfg_r,
          seq_crit: seq_crit_r,
          cd_ramp: cd_ramp_r,
          fe_ctrl: fe_ctrl_r,
          cdc_ctrl: cdc_ctrl_r,
          tr_ctrl: tr_ctrl_r,
          adapt_ctrl: adapt_ctrl_r,
          foe_ctrl: foe_ctrl_r,
          cpe_ctrl: cpe_ctrl_r,
          fs_ctrl: fs_ctrl_r,
          out_ctrl: out_ctrl_r,
          mon_ctrl: mon_ctrl_r,
          adapt_step: adapt_step_r
      };

  gsv_ctrl_capture u_capture (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_latch      (latch_r),
      .i_fe_status  (i_fe_status),
      .i_cdc_status (i_cdc_status),
      .i_mon_status (i_mon_status),
      .o_power_x    (power_x),
      .o_power_y    (power_y),
      .o_scan_peak  (scan_peak),
      .o_scan_metric(scan_metric),
      .o_mon        (mon_latched)
  );

  gsv_ctrl_rdmux #(
      .P(P)
  ) u_rdmux (
      .i_index       (i_index),
      .i_words       (words),
      .i_stage       (stage_r),
      .i_active      (i_active),
      .i_pending     (i_pending),
      .i_seq_pending (i_seq_pending),
      .i_gen_busy    (i_gen_busy),
      .i_gen_ready   (i_gen_ready),
      .i_in_flight   (i_in_flight),
      .i_ramp        (i_ramp),
      .i_tag         (i_tag),
      .i_tail_tag    (i_tail_tag),
      .i_scan_disp   (i_scan_disp),
      .i_scan_valid  (i_scan_valid),
      .i_seq_state   (i_seq_state),
      .i_los         (i_los),
      .i_stage_met   (i_stage_met),
      .i_retries     (i_retries),
      .i_stage_blocks(i_stage_blocks),
      .i_fe_status   (i_fe_status),
      .i_tr_status   (i_tr_status),
      .i_adapt_status(i_adapt_status),
      .i_foe_status  (i_foe_status),
      .i_cpe_status  (i_cpe_status),
      .i_fs_status   (i_fs_status),
      .i_mon_status  (i_mon_status),
      .i_power_x     (power_x),
      .i_power_y     (power_y),
      .i_scan_peak   (scan_peak),
      .i_scan_metric (scan_metric),
      .i_cdc_gen_busy(i_cdc_status.gen_busy),
      .i_mon         (mon_latched),
      .o_rdata       (o_rdata),
      .o_hit         (hit),
      .o_read_only   (read_only),
      .o_staging     (staging)
  );

  assign ps_index = i_index[3:0];
  assign o_err    = !hit || (i_write && (read_only || (staging && i_pending)));
  assign write    = i_valid && i_write && !o_err;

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
      seq_crit_r     <= SEQ_CRIT_RESET;
      cd_ramp_r      <= CD_RAMP_RESET;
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
      adapt_step_r   <= ADAPT_STEP_RESET;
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
        I_SEQ_FREQ_TOL: seq_freq_tol_r <= merge(seq_freq_tol_r, i_wdata, i_strb, SEQ_FREQ_TOL_MASK);
        I_SCAN_STEP: scan_step_r <= merge(scan_step_r, i_wdata, i_strb, HALF_MASK);
        I_LOS_CFG: los_cfg_r <= merge(los_cfg_r, i_wdata, i_strb, LOS_CFG_MASK);
        I_SEQ_CRIT: seq_crit_r <= merge(seq_crit_r, i_wdata, i_strb, SEQ_CRIT_MASK);
        I_CD_RAMP: cd_ramp_r <= merge(cd_ramp_r, i_wdata, i_strb, CD_RAMP_MASK);
        I_FE_CTRL: fe_ctrl_r <= merge(fe_ctrl_r, i_wdata, i_strb, FE_CTRL_MASK);
        I_CDC_CTRL: cdc_ctrl_r <= merge(cdc_ctrl_r, i_wdata, i_strb, CDC_CTRL_MASK);
        I_TR_CTRL: tr_ctrl_r <= merge(tr_ctrl_r, i_wdata, i_strb, TR_CTRL_MASK);
        I_ADAPT_CTRL: adapt_ctrl_r <= merge(adapt_ctrl_r, i_wdata, i_strb, ADAPT_CTRL_MASK);
        I_FOE_CTRL: foe_ctrl_r <= merge(foe_ctrl_r, i_wdata, i_strb, FOE_CTRL_MASK);
        I_CPE_CTRL: cpe_ctrl_r <= merge(cpe_ctrl_r, i_wdata, i_strb, CPE_CTRL_MASK);
        I_FS_CTRL: fs_ctrl_r <= merge(fs_ctrl_r, i_wdata, i_strb, FS_CTRL_MASK);
        I_OUT_CTRL: out_ctrl_r <= merge(out_ctrl_r, i_wdata, i_strb, OUT_CTRL_MASK);
        I_MON_CTRL: mon_ctrl_r <= merge(mon_ctrl_r, i_wdata, i_strb, MON_CTRL_MASK);
        I_ADAPT_STEP: adapt_step_r <= merge(adapt_step_r, i_wdata, i_strb, ADAPT_STEP_MASK);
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
    end else begin
      commit_r    <= pulse(I_PSET_CMD, PSET_COMMIT);
      force_r     <= pulse(I_SEQ_CTRL, SEQ_FORCE);
      freq_est_r  <= pulse(I_TR_CTRL, 2);
      reinit_r    <= pulse(I_ADAPT_CTRL, 5);
      foe_first_r <= pulse(I_FOE_CTRL, 2);
      latch_r     <= pulse(I_MON_CTRL, 0);
      snap_arm_r  <= pulse(I_MON_CTRL, 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_clear = '0;
    if (write && (i_index == I_IRQ_STATUS)) begin
      irq_clear = merge('0, i_wdata, i_strb, IRQ_MASK);
    end
    irq_enable_nxt = irq_enable_r;
    if (write && (i_index == I_IRQ_ENABLE)) begin
      irq_enable_nxt = merge(irq_enable_r, i_wdata, i_strb, IRQ_MASK);
    end
  end

  gsv_ctrl_irq u_irq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_events    (i_events),
      .i_clear     (irq_clear),
      .i_enable    (irq_enable_r),
      .i_enable_nxt(irq_enable_nxt),
      .o_status    (irq_status),
      .o_irq       (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_stage = unpack_set(stage_r);
  assign o_commit = commit_r;
  assign o_soft_rst = ctrl_r[CTRL_SOFT_RST];
  assign o_disp_sel = ctrl_r[CTRL_DISP_SEL];
  assign o_ramp_step = cd_ramp_r[RAMP_STEP_W-1:0];
  assign o_ramp_blocks = cd_ramp_r[RAMP_BLOCKS+:RAMP_BLOCKS_W];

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
  assign o_freq_tol = seq_freq_tol_r[23:0];
  assign o_rde_updates = seq_crit_r[7:0];
  assign o_dd_updates = seq_crit_r[15:8];
  assign o_freq_blocks = seq_crit_r[23:16];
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
          cma_step: adapt_step_r[3:0],
          rde_step: adapt_step_r[7:4],
          dd_step: adapt_step_r[11:8],
          gear: adapt_step_r[13:12],
          gear_updates: adapt_step_r[23:16],
          acc_beats: adapt_ctrl_r[23:16],
          center_en: adapt_ctrl_r[3],
          sing_en: adapt_ctrl_r[4],
          sing_shift: adapt_ctrl_r[15:12],
          reinit: reinit_r,
          leak_shift: adapt_step_r[28:24]
      };

  assign o_foe_ctrl = '{
          en: foe_ctrl_r[0],
          hold: foe_ctrl_r[1],
          first: foe_first_r,
          shift: foe_ctrl_r[7:4],
          length: foe_ctrl_r[15:8]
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
`endif

endmodule
