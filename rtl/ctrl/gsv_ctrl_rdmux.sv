// =============================================================================
// gsv_ctrl_rdmux.sv : register read multiplexer and address decode
// =============================================================================

module gsv_ctrl_rdmux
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
    input logic       [REG_W-1:0] i_index,
    input reg_words_t             i_words,
    input ps_words_t              i_stage,
    input param_set_t             i_active,

    // commit
    input logic                     i_pending,
    input logic                     i_seq_pending,
    input logic                     i_gen_busy,
    input logic                     i_gen_ready,
    input logic                     i_in_flight,
    input logic                     i_ramp,
    input logic                     i_tag,
    input logic                     i_tail_tag,
    input logic signed [DISP_W-1:0] i_scan_disp,
    input logic                     i_scan_valid,

    // sequencer and LOS
    input seq_state_e        i_seq_state,
    input logic              i_los,
    input logic              i_stage_met,
    input logic       [ 7:0] i_retries,
    input logic       [15:0] i_stage_blocks,

    // live unit status
    /* verilator lint_off UNUSEDSIGNAL */
    input fe_status_t    i_fe_status,
    input tr_status_t    i_tr_status,
    input adapt_status_t i_adapt_status,
    input foe_status_t   i_foe_status,
    input cpe_status_t   i_cpe_status,
    input fs_status_t    i_fs_status,
    input mon_status_t   i_mon_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // captured status
    input logic        [    POWER_W-1:0] i_power_x,
    input logic        [    POWER_W-1:0] i_power_y,
    input logic        [SCAN_ADDR_W-1:0] i_scan_peak,
    input logic        [     SCAN_W-1:0] i_scan_metric,
    input logic                          i_cdc_gen_busy,
    /* verilator lint_off UNUSEDSIGNAL */  // snapshot flags are read live
    input mon_status_t                   i_mon,
    /* verilator lint_on UNUSEDSIGNAL */

    output word_t o_rdata,
    output logic  o_hit,
    output logic  o_read_only,
    output logic  o_staging
);

  localparam int FFT_T = NFFT / (4 * P);

  logic            hit;
  logic            read_only;
  logic            staging;
  word_t           rdata;
  ps_words_t       active_words;
  ps_words_t       stage_words;
  logic      [3:0] ps_index;

  assign active_words = pack_set(i_active);
  assign stage_words  = pack_set(unpack_set(i_stage));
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
        I_CTRL:         rdata = i_words.ctrl;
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
          rdata[PSET_RAMP]        = i_ramp;
        end
        I_SCAN_DISP: begin
          read_only = 1'b1;
          rdata     = {i_scan_valid, {(31 - DISP_W) {i_scan_disp[DISP_W-1]}}, i_scan_disp};
        end
        I_IRQ_STATUS:   rdata = i_words.irq_status;
        I_IRQ_ENABLE:   rdata = i_words.irq_enable;
        I_SEQ_CTRL:     rdata = i_words.seq_ctrl;
        I_SEQ_STATUS: begin
          read_only = 1'b1;
          rdata     = {i_stage_blocks, i_retries, 2'd0, i_stage_met, i_los, i_seq_state};
        end
        I_SEQ_TIMEOUT0: rdata = i_words.seq_timeout0;
        I_SEQ_TIMEOUT1: rdata = i_words.seq_timeout1;
        I_SEQ_ACQ:      rdata = i_words.seq_acq;
        I_SEQ_THRESH:   rdata = i_words.seq_thresh;
        I_SEQ_FREQ_TOL: rdata = i_words.seq_freq_tol;
        I_SCAN_STEP:    rdata = i_words.scan_step;
        I_LOS_CFG:      rdata = i_words.los_cfg;
        I_SEQ_CRIT:     rdata = i_words.seq_crit;
        I_CD_RAMP:      rdata = i_words.cd_ramp;
        I_FE_CTRL:      rdata = i_words.fe_ctrl;
        I_CDC_CTRL:     rdata = i_words.cdc_ctrl;
        I_TR_CTRL:      rdata = i_words.tr_ctrl;
        I_ADAPT_CTRL:   rdata = i_words.adapt_ctrl;
        I_FOE_CTRL:     rdata = i_words.foe_ctrl;
        I_CPE_CTRL:     rdata = i_words.cpe_ctrl;
        I_FS_CTRL:      rdata = i_words.fs_ctrl;
        I_OUT_CTRL:     rdata = i_words.out_ctrl;
        I_MON_CTRL:     rdata = i_words.mon_ctrl;
        I_ADAPT_STEP:   rdata = i_words.adapt_step;
        default: begin
          read_only = 1'b1;
          case (i_index)
            I_FE_POWER:     rdata = {i_power_y, i_power_x};
            I_FE_GAIN:      rdata = {i_fe_status.agc_gain_y, i_fe_status.agc_gain_x};
            I_CDC_STATUS:   rdata = {7'd0, i_scan_peak, 15'd0, i_cdc_gen_busy};
            I_CDC_METRIC:   rdata = i_scan_metric;
            I_TR_STATUS:    rdata = {16'd0, i_tr_status.fill, 7'd0, i_tr_status.locked};
            I_TR_DELTA:     rdata = word_t'(signed'(i_tr_status.delta));
            I_ADAPT_STATUS: begin
              rdata = {
                i_adapt_status.error_power,
                10'd0,
                i_adapt_status.uneven,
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
            I_MON_BER_ERR:  rdata = i_mon.ber_errors;
            I_MON_BER_BITS: rdata = i_mon.ber_bits;
            I_MON_EVM_SUM:  rdata = i_mon.evm_sum;
            I_MON_EVM_CNT:  rdata = i_mon.evm_count;
            I_MON_NOISE:    rdata = {i_mon.inv_var, i_mon.noise_var};
            I_MON_EVENTS:   rdata = {i_mon.sing, i_mon.slips};
            I_MON_HDR_LOSS: rdata = {16'd0, i_mon.hdr_loss};
            I_MON_DROPS:    rdata = i_mon.drops;
            I_MON_SNAP:     rdata = {31'd0, i_mon_status.snap_busy};
            I_MON_SLIPS:    rdata = {i_mon.slip_unrepaired, i_mon.slip_detect};
            I_MON_STEPS:    rdata = {16'd0, i_mon.steps};
            I_MON_FREQ:     rdata = i_mon_status.freq_khz;
            I_MON_SNR:      rdata = word_t'(signed'(i_mon_status.snr));
            I_MON_DGD:      rdata = {i_mon_status.taps_valid, 15'd0, i_mon_status.dgd};
            I_MON_CD:       rdata = word_t'(signed'(i_mon_status.residual));
            I_MON_CD_TOTAL: rdata = i_mon_status.disp;
            default: begin
              hit   = 1'b0;
              rdata = '0;
            end
          endcase
        end
      endcase
    end
  end

  assign o_rdata     = rdata;
  assign o_hit       = hit;
  assign o_read_only = read_only;
  assign o_staging   = staging;

endmodule
