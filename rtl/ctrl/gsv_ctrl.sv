// =============================================================================
// gsv_ctrl.sv : control unit
// =============================================================================

module gsv_ctrl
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

    // APB4 register port
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [17:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // datapath reset and parameter sets
    output logic        o_dp_rst_n,
    output param_bank_t o_bank,
    output logic        o_in_blk_start,
    output logic        o_in_set,
    input  sb_t         i_cdc_sb,
    input  sb_t         i_tr_sb,
    input  logic        i_tail_set,
    input  logic        i_tail_valid,

    // unit controls and status
    output fe_ctrl_t                        o_fe_ctrl,
    input  fe_status_t                      i_fe_status,
    output cdc_ctrl_t                       o_cdc_ctrl,
    input  cdc_status_t                     i_cdc_status,
    output logic          [SCAN_ADDR_W-1:0] o_scan_raddr,
    input  logic          [     SCAN_W-1:0] i_scan_rdata,
    output tr_ctrl_t                        o_tr_ctrl,
    input  tr_status_t                      i_tr_status,
    output adapt_ctrl_t                     o_adapt_ctrl,
    input  adapt_status_t                   i_adapt_status,
    output foe_ctrl_t                       o_foe_ctrl,
    input  foe_status_t                     i_foe_status,
    input  logic signed   [      NCO_W-1:0] i_foe_residual,
    output cpe_ctrl_t                       o_cpe_ctrl,
    input  cpe_status_t                     i_cpe_status,
    output fs_ctrl_t                        o_fs_ctrl,
    input  fs_status_t                      i_fs_status,
    output out_ctrl_t                       o_out_ctrl,
    input  logic                            i_out_drop,
    output mon_ctrl_t                       o_mon_ctrl,
    input  mon_status_t                     i_mon_status,

    // snapshot read port
    output logic                   o_snap_req,
    output logic [SNAP_ADDR_W-1:0] o_snap_addr,
    input  logic                   i_snap_ack,
    input  logic                   i_snap_err,
    input  logic [           31:0] i_snap_rdata
);

  // ---------------------------------------------------------------------------
  // Datapath reset
  // ---------------------------------------------------------------------------
  logic soft_rst;
  logic dp_rst_n_r;
  logic flow_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !soft_rst;
    end
  end

  assign o_dp_rst_n = dp_rst_n_r;
  assign flow_rst_n = i_rst_n && dp_rst_n_r;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  logic              reg_valid;
  logic              reg_write;
  logic  [REG_W-1:0] reg_index;
  word_t             reg_wdata;
  logic  [      3:0] reg_strb;
  word_t             reg_rdata;
  logic              reg_err;

  gsv_ctrl_apb u_apb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .o_prdata    (o_prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .i_dp_busy   (soft_rst || !dp_rst_n_r),
      .o_reg_valid (reg_valid),
      .o_reg_write (reg_write),
      .o_reg_index (reg_index),
      .o_reg_wdata (reg_wdata),
      .o_reg_strb  (reg_strb),
      .i_reg_rdata (reg_rdata),
      .i_reg_err   (reg_err),
      .o_scan_raddr(o_scan_raddr),
      .i_scan_rdata(i_scan_rdata),
      .o_snap_req  (o_snap_req),
      .o_snap_addr (o_snap_addr),
      .i_snap_ack  (i_snap_ack),
      .i_snap_err  (i_snap_err),
      .i_snap_rdata(i_snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  logic                                 pending;
  logic                                 seq_pending;
  logic                                 gen_busy;
  logic                                 gen_ready;
  logic                                 in_flight;
  logic                                 seq_busy;
  logic                                 commit_done;
  logic                                 ramp;
  logic        [  RAMP_STEP_W-1:0]      ramp_step;
  logic        [RAMP_BLOCKS_W-1:0]      ramp_blocks;
  logic signed [       DISP_W-1:0]      scan_disp;
  logic                                 scan_valid;
  logic                                 scan_result;
  param_set_t                           stage;
  logic                                 sw_commit;
  logic                                 disp_sel;

  seq_state_e                           seq_state;
  logic                                 stage_met;
  logic        [              7:0]      retries;
  logic        [             15:0]      stage_blocks;
  logic                                 seq_en;
  logic                                 seq_hold;
  logic                                 skip_scan;
  logic                                 force_state_pulse;
  logic        [              3:0]      force_state;
  logic        [              6:0][7:0] timeout;
  logic        [              7:0]      cma_blocks;
  logic        [              7:0]      phase_blocks;
  logic        [             15:0]      rde_thresh;
  logic        [             15:0]      dd_thresh;
  logic        [             23:0]      freq_tol;
  logic        [              7:0]      rde_updates;
  logic        [              7:0]      dd_updates;
  logic        [              7:0]      freq_blocks;
  logic signed [             15:0]      scan_step;
  logic        [      POWER_W-1:0]      los_thresh;
  logic        [              7:0]      los_blocks;
  logic                                 los;
  logic                                 los_enter;
  logic                                 los_exit;

  fe_ctrl_t                             reg_fe_ctrl;
  logic                                 reg_scan_en;
  logic        [              7:0]      reg_scan_blocks;
  tr_ctrl_t                             reg_tr_ctrl;
  adapt_ctrl_t                          reg_adapt_ctrl;
  foe_ctrl_t                            reg_foe_ctrl;
  cpe_ctrl_t                            reg_cpe_ctrl;
  fs_ctrl_t                             reg_fs_ctrl;
  out_ctrl_t                            reg_out_ctrl;

  logic        [        IRQ_N-1:0]      events;
  param_bank_t                          bank;
  logic                                 in_set;

  gsv_ctrl_regs #(
      .P(P)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (reg_valid),
      .i_write       (reg_write),
      .i_index       (reg_index),
      .i_wdata       (reg_wdata),
      .i_strb        (reg_strb),
      .o_rdata       (reg_rdata),
      .o_err         (reg_err),
      .i_pending     (pending),
      .i_seq_pending (seq_pending),
      .i_gen_busy    (gen_busy),
      .i_gen_ready   (gen_ready),
      .i_in_flight   (in_flight),
      .i_ramp        (ramp),
      .i_tag         (in_set),
      .i_tail_tag    (i_tail_set),
      .i_active      (bank[in_set]),
      .i_scan_disp   (scan_disp),
      .i_scan_valid  (scan_valid),
      .o_stage       (stage),
      .o_commit      (sw_commit),
      .o_soft_rst    (soft_rst),
      .o_disp_sel    (disp_sel),
      .o_ramp_step   (ramp_step),
      .o_ramp_blocks (ramp_blocks),
      .i_seq_state   (seq_state),
      .i_los         (los),
      .i_stage_met   (stage_met),
      .i_retries     (retries),
      .i_stage_blocks(stage_blocks),
      .o_seq_en      (seq_en),
      .o_seq_hold    (seq_hold),
      .o_skip_scan   (skip_scan),
      .o_force       (force_state_pulse),
      .o_force_state (force_state),
      .o_timeout     (timeout),
      .o_cma_blocks  (cma_blocks),
      .o_phase_blocks(phase_blocks),
      .o_rde_thresh  (rde_thresh),
      .o_dd_thresh   (dd_thresh),
      .o_freq_tol    (freq_tol),
      .o_rde_updates (rde_updates),
      .o_dd_updates  (dd_updates),
      .o_freq_blocks (freq_blocks),
      .o_scan_step   (scan_step),
      .o_los_thresh  (los_thresh),
      .o_los_blocks  (los_blocks),
      .o_fe_ctrl     (reg_fe_ctrl),
      .o_scan_en     (reg_scan_en),
      .o_scan_blocks (reg_scan_blocks),
      .o_tr_ctrl     (reg_tr_ctrl),
      .o_adapt_ctrl  (reg_adapt_ctrl),
      .o_foe_ctrl    (reg_foe_ctrl),
      .o_cpe_ctrl    (reg_cpe_ctrl),
      .o_fs_ctrl     (reg_fs_ctrl),
      .o_out_ctrl    (reg_out_ctrl),
      .o_mon_ctrl    (o_mon_ctrl),
      .i_fe_status   (i_fe_status),
      .i_cdc_status  (i_cdc_status),
      .i_tr_status   (i_tr_status),
      .i_adapt_status(i_adapt_status),
      .i_foe_status  (i_foe_status),
      .i_cpe_status  (i_cpe_status),
      .i_fs_status   (i_fs_status),
      .i_mon_status  (i_mon_status),
      .i_events      (events),
      .o_irq         (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Commit path
  // ---------------------------------------------------------------------------
  logic                     seq_commit;
  logic                     gen_start;
  logic                     gen_bank;
  logic signed [DISP_W-1:0] gen_disp;
  logic        [      15:0] gen_scale;
  logic                     ramp_en;
  sb_t                      det_sb;

  // Tag that ends the handover to TIMING. From P = 64 up the timing output
  // leads the detector window by a block or more, so the handover waits for
  // the window. At P = 16 the lead is a quarter of a block, which made no
  // measurable difference to the frequency preload, and the output tag serves.
  localparam bit HANDOVER_ON_WINDOW = (P >= 64);

  always_comb begin
    if (HANDOVER_ON_WINDOW) begin
      det_sb       = '0;
      det_sb.valid = i_tr_status.det_valid;
      det_sb.set   = i_tr_status.det_set;
    end else begin
      det_sb = i_tr_sb;
    end
  end

  // A dispersion change is ramped only while the taps adapt in DD
  assign ramp_en = (o_adapt_ctrl.mode == ADAPT_DD) && !o_adapt_ctrl.hold;

  gsv_ctrl_commit #(
      .P(P)
  ) u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (dp_rst_n_r),
      .i_soft_rst    (soft_rst),
      .i_stage       (stage),
      .i_disp_sel    (disp_sel),
      .i_sw_commit   (sw_commit),
      .i_seq_commit  (seq_commit),
      .i_ramp_en     (ramp_en),
      .i_ramp_step   (ramp_step),
      .i_ramp_blocks (ramp_blocks),
      .i_scan_done   (i_cdc_status.scan_done),
      .i_scan_peak   (i_cdc_status.scan_peak),
      .i_scan_step   (scan_step),
      .o_bank        (bank),
      .o_in_blk_start(o_in_blk_start),
      .o_in_set      (in_set),
      .i_cdc_sb      (i_cdc_sb),
      .i_det_sb      (det_sb),
      .i_tail_set    (i_tail_set),
      .i_tail_valid  (i_tail_valid),
      .o_gen_start   (gen_start),
      .o_gen_bank    (gen_bank),
      .o_gen_disp    (gen_disp),
      .o_gen_scale   (gen_scale),
      .i_gen_done    (i_cdc_status.gen_done),
      .o_pending     (pending),
      .o_seq_pending (seq_pending),
      .o_gen_busy    (gen_busy),
      .o_gen_ready   (gen_ready),
      .o_in_flight   (in_flight),
      .o_seq_busy    (seq_busy),
      .o_commit_done (commit_done),
      .o_ramp        (ramp),
      .o_scan_disp   (scan_disp),
      .o_scan_valid  (scan_valid),
      .o_scan_result (scan_result)
  );

  assign o_bank   = bank;
  assign o_in_set = in_set;

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------
  gsv_ctrl_los u_los (
      .i_clk        (i_clk),
      .i_rst_n      (flow_rst_n),
      .i_blk_start  (o_in_blk_start),
      .i_power_valid(i_fe_status.power_valid),
      .i_power_x    (i_fe_status.power_x),
      .i_power_y    (i_fe_status.power_y),
      .i_adc_gap    (i_fe_status.adc_gap),
      .i_thresh     (los_thresh),
      .i_blocks     (los_blocks),
      .o_los        (los),
      .o_enter      (los_enter),
      .o_exit       (los_exit)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic        seq_scan_en;
  logic        seq_loop_en;
  logic        seq_freq_est;
  adapt_mode_e seq_adapt_mode;
  logic        seq_foe_en;
  logic        seq_foe_first;
  logic        seq_cpe_en;
  logic        seq_tracker_en;
  logic        seq_fs_en;
  logic        seq_out_en;
  logic        los_hold;
  logic        locked_event;
  logic        retry_event;
  logic        met_event;

  gsv_ctrl_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (flow_rst_n),
      .i_blk_start   (o_in_blk_start),
      .i_en          (seq_en),
      .i_hold        (seq_hold),
      .i_skip_scan   (skip_scan),
      .i_force       (force_state_pulse),
      .i_force_state (force_state),
      .i_timeout     (timeout),
      .i_cma_blocks  (cma_blocks),
      .i_phase_blocks(phase_blocks),
      .i_rde_thresh  (rde_thresh),
      .i_dd_thresh   (dd_thresh),
      .i_rde_updates (rde_updates),
      .i_dd_updates  (dd_updates),
      .i_freq_tol    (freq_tol),
      .i_freq_blocks (freq_blocks),
      .i_los         (los),
      .i_scan_result (scan_result),
      .i_seq_busy    (seq_busy),
      .i_freq_done   (i_tr_status.freq_done),
      .i_tr_locked   (i_tr_status.locked),
      .i_elastic_err (i_tr_status.elastic_err),
      .i_adapt_update(i_adapt_status.update),
      .i_error_power (i_adapt_status.error_power),
      .i_uneven      (i_adapt_status.uneven),
      .i_foe_update  (i_foe_status.update),
      .i_foe_residual(i_foe_residual),
      .i_radii_valid (i_cpe_status.radii_valid),
      .i_collapse    (i_cpe_status.collapse),
      .i_fs_locked   (i_fs_status.locked),
      .o_seq_commit  (seq_commit),
      .o_scan_en     (seq_scan_en),
      .o_loop_en     (seq_loop_en),
      .o_freq_est    (seq_freq_est),
      .o_adapt_mode  (seq_adapt_mode),
      .o_foe_en      (seq_foe_en),
      .o_foe_first   (seq_foe_first),
      .o_cpe_en      (seq_cpe_en),
      .o_tracker_en  (seq_tracker_en),
      .o_fs_en       (seq_fs_en),
      .o_out_en      (seq_out_en),
      .o_los_hold    (los_hold),
      .o_state       (seq_state),
      .o_stage_met   (stage_met),
      .o_retries     (retries),
      .o_stage_blocks(stage_blocks),
      .o_locked_event(locked_event),
      .o_retry_event (retry_event),
      .o_met_event   (met_event)
  );

  // ---------------------------------------------------------------------------
  // Unit controls, register or sequencer
  // ---------------------------------------------------------------------------
  always_comb begin
    o_fe_ctrl              = reg_fe_ctrl;
    o_fe_ctrl.hold         = reg_fe_ctrl.hold || los_hold;

    o_cdc_ctrl.gen_start   = gen_start;
    o_cdc_ctrl.gen_bank    = gen_bank;
    o_cdc_ctrl.gen_disp    = gen_disp;
    o_cdc_ctrl.gen_scale   = gen_scale;
    o_cdc_ctrl.scan_en     = seq_en ? seq_scan_en : reg_scan_en;
    o_cdc_ctrl.scan_blocks = reg_scan_blocks;

    o_tr_ctrl              = reg_tr_ctrl;
    o_tr_ctrl.hold         = reg_tr_ctrl.hold || los_hold;
    o_tr_ctrl.loop_en      = seq_en ? seq_loop_en : reg_tr_ctrl.loop_en;
    o_tr_ctrl.freq_est     = reg_tr_ctrl.freq_est || seq_freq_est;

    o_adapt_ctrl           = reg_adapt_ctrl;
    o_adapt_ctrl.hold      = reg_adapt_ctrl.hold || los_hold;
    o_adapt_ctrl.mode      = seq_en ? seq_adapt_mode : reg_adapt_ctrl.mode;

    o_foe_ctrl             = reg_foe_ctrl;
    o_foe_ctrl.hold        = reg_foe_ctrl.hold || los_hold;
    o_foe_ctrl.en          = seq_en ? seq_foe_en : reg_foe_ctrl.en;
    o_foe_ctrl.first       = reg_foe_ctrl.first || seq_foe_first;

    o_cpe_ctrl             = reg_cpe_ctrl;
    o_cpe_ctrl.hold        = reg_cpe_ctrl.hold || los_hold;
    o_cpe_ctrl.en          = seq_en ? seq_cpe_en : reg_cpe_ctrl.en;
    o_cpe_ctrl.tracker_en  = seq_en ? seq_tracker_en : reg_cpe_ctrl.tracker_en;

    o_fs_ctrl              = reg_fs_ctrl;
    o_fs_ctrl.en           = seq_en ? seq_fs_en : reg_fs_ctrl.en;

    o_out_ctrl             = reg_out_ctrl;
    o_out_ctrl.en          = seq_en ? seq_out_en : reg_out_ctrl.en;
  end

  // ---------------------------------------------------------------------------
  // Interrupt sources
  // ---------------------------------------------------------------------------
  logic collapse_r;

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      collapse_r <= 1'b0;
    end else begin
      collapse_r <= i_cpe_status.collapse;
    end
  end

  always_comb begin
    events                  = '0;
    events[IRQ_COMMIT_DONE] = commit_done;
    events[IRQ_SEQ_LOCKED]  = locked_event;
    events[IRQ_SEQ_RETRY]   = retry_event;
    events[IRQ_LOS_ENTER]   = los_enter;
    events[IRQ_LOS_EXIT]    = los_exit;
    events[IRQ_ELASTIC]     = i_tr_status.elastic_err;
    events[IRQ_SLIP]        = i_fs_status.slip;
    events[IRQ_HDR_LOST]    = i_fs_status.hdr_lost;
    events[IRQ_SING]        = i_adapt_status.sing_event;
    events[IRQ_COLLAPSE]    = i_cpe_status.collapse && !collapse_r;
    events[IRQ_DROP]        = i_out_drop;
    events[IRQ_SNAP_DONE]   = i_mon_status.snap_done;
    events[IRQ_SCAN_DONE]   = i_cdc_status.scan_done;
    events[IRQ_ADC_GAP]     = i_fe_status.adc_gap;
    events[IRQ_STAGE_MET]   = met_event;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_dp_reset_follows :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_dp_rst_n);

  a_soft_reset_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_rst |=> !o_dp_rst_n);

  a_no_snap_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_req |-> o_dp_rst_n);

  a_block_period :
  assert property (@(posedge i_clk) disable iff (!flow_rst_n)
    o_in_blk_start |-> ##(NFFT / (4 * P)) o_in_blk_start);

  a_block_single :
  assert property (@(posedge i_clk) disable iff (!flow_rst_n) o_in_blk_start |=> !o_in_blk_start);
`endif

  // i_pprot is accepted and ignored
  logic unused;
  assign unused = ^i_pprot;

endmodule
