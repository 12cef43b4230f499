// =============================================================================
// gsv_top.sv : Geyserville-DSP receive subsystem
// =============================================================================

module gsv_top
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_tr_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_carrier_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC lanes, sample 0 first in time
    input logic                      i_adc_valid,
    input logic [2*P-1:0][ADC_W-1:0] i_adc_xi,
    input logic [2*P-1:0][ADC_W-1:0] i_adc_xq,
    input logic [2*P-1:0][ADC_W-1:0] i_adc_yi,
    input logic [2*P-1:0][ADC_W-1:0] i_adc_yq,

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

    // AXI4-Stream LLRs to the FEC decoder
    output logic                           o_tvalid,
    input  logic                           i_tready,
    output logic [   LLR_SLOT_W*(P+1)-1:0] o_tdata,
    output logic [(P+1)+2+$clog2(P+2)-1:0] o_tuser,
    output logic                           o_tlast,

    output logic o_irq
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int ERR_SLOTS = err_slots(P);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                            dp_rst_n;
  param_bank_t                     bank;
  logic                            in_blk_start;
  logic                            in_set;
  sb_t                             cdc_sb;
  sb_t                             tr_sb;
  logic                            tail_set;
  logic                            tail_valid;

  fe_ctrl_t                        fe_ctrl;
  fe_status_t                      fe_status;
  cdc_ctrl_t                       cdc_ctrl;
  cdc_status_t                     cdc_status;
  tr_ctrl_t                        tr_ctrl;
  tr_status_t                      tr_status;
  adapt_ctrl_t                     adapt_ctrl;
  adapt_status_t                   adapt_status;
  foe_ctrl_t                       foe_ctrl;
  foe_status_t                     foe_status;
  logic          [      NCO_W-1:0] foe_residual;
  cpe_ctrl_t                       cpe_ctrl;
  cpe_status_t                     cpe_status;
  fs_ctrl_t                        fs_ctrl;
  fs_status_t                      fs_status;
  out_ctrl_t                       out_ctrl;
  logic                            out_drop;
  mon_ctrl_t                       mon_ctrl;
  mon_status_t                     mon_status;

  logic          [SCAN_ADDR_W-1:0] scan_raddr;
  logic          [     SCAN_W-1:0] scan_rdata;

  logic                            snap_req;
  logic          [SNAP_ADDR_W-1:0] snap_addr;
  logic                            snap_ack;
  logic                            snap_err;
  logic          [           31:0] snap_rdata;

  gsv_ctrl #(
      .P(P)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_dp_rst_n    (dp_rst_n),
      .o_bank        (bank),
      .o_in_blk_start(in_blk_start),
      .o_in_set      (in_set),
      .i_cdc_sb      (cdc_sb),
      .i_tr_sb       (tr_sb),
      .i_tail_set    (tail_set),
      .i_tail_valid  (tail_valid),
      .o_fe_ctrl     (fe_ctrl),
      .i_fe_status   (fe_status),
      .o_cdc_ctrl    (cdc_ctrl),
      .i_cdc_status  (cdc_status),
      .o_scan_raddr  (scan_raddr),
      .i_scan_rdata  (scan_rdata),
      .o_tr_ctrl     (tr_ctrl),
      .i_tr_status   (tr_status),
      .o_adapt_ctrl  (adapt_ctrl),
      .i_adapt_status(adapt_status),
      .o_foe_ctrl    (foe_ctrl),
      .i_foe_status  (foe_status),
      .i_foe_residual(foe_residual),
      .o_cpe_ctrl    (cpe_ctrl),
      .i_cpe_status  (cpe_status),
      .o_fs_ctrl     (fs_ctrl),
      .i_fs_status   (fs_status),
      .o_out_ctrl    (out_ctrl),
      .i_out_drop    (out_drop),
      .o_mon_ctrl    (mon_ctrl),
      .i_mon_status  (mon_status),
      .o_snap_req    (snap_req),
      .o_snap_addr   (snap_addr),
      .i_snap_ack    (snap_ack),
      .i_snap_err    (snap_err),
      .i_snap_rdata  (snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  sb_t            fe_sb;
  smp_t [2*P-1:0] fe_x;
  smp_t [2*P-1:0] fe_y;

  gsv_fe #(
      .P(P)
  ) u_fe (
      .i_clk      (i_clk),
      .i_rst_n    (dp_rst_n),
      .i_adc_valid(i_adc_valid),
      .i_adc_xi   (i_adc_xi),
      .i_adc_xq   (i_adc_xq),
      .i_adc_yi   (i_adc_yi),
      .i_adc_yq   (i_adc_yq),
      .i_blk_start(in_blk_start),
      .i_set      (in_set),
      .i_bank     (bank),
      .i_ctrl     (fe_ctrl),
      .o_status   (fe_status),
      .o_sb       (fe_sb),
      .o_x        (fe_x),
      .o_y        (fe_y)
  );

  // ---------------------------------------------------------------------------
  // Dispersion compensator
  // ---------------------------------------------------------------------------
  smp_t [2*P-1:0] cdc_x;
  smp_t [2*P-1:0] cdc_y;

  gsv_cdc #(
      .P(P)
  ) u_cdc (
      .i_clk       (i_clk),
      .i_hard_rst_n(i_rst_n),
      .i_rst_n     (dp_rst_n),
      .i_sb        (fe_sb),
      .i_x         (fe_x),
      .i_y         (fe_y),
      .i_bank      (bank),
      .i_ctrl      (cdc_ctrl),
      .o_status    (cdc_status),
      .i_scan_raddr(scan_raddr),
      .o_scan_rdata(scan_rdata),
      .o_sb        (cdc_sb),
      .o_x         (cdc_x),
      .o_y         (cdc_y)
  );

  // ---------------------------------------------------------------------------
  // Timing recovery
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0]      tr_count;
  smp_t [  SLOTS-1:0][1:0] tr_x;
  smp_t [  SLOTS-1:0][1:0] tr_y;

  gsv_tr #(
      .P(P)
  ) u_tr (
      .i_clk   (i_clk),
      .i_rst_n (dp_rst_n),
      .i_sb    (cdc_sb),
      .i_x     (cdc_x),
      .i_y     (cdc_y),
      .i_bank  (bank),
      .i_ctrl  (tr_ctrl),
      .o_status(tr_status),
      .o_sb    (tr_sb),
      .o_count (tr_count),
      .o_x     (tr_x),
      .o_y     (tr_y)
  );

  // ---------------------------------------------------------------------------
  // MIMO filter and adaptation
  // ---------------------------------------------------------------------------
  logic        [    SEQ_W-1:0]              mimo_in_seq;
  logic        [    SLOTS-1:0]              mimo_in_err;
  tap_set_t                                 taps;
  logic                                     tap_load;
  logic signed [ OFFSET_W-1:0]              tap_offset;

  sb_t                                      mimo_sb;
  logic        [  COUNT_W-1:0]              mimo_count;
  sym_t        [    SLOTS-1:0]              mimo_x;
  sym_t        [    SLOTS-1:0]              mimo_y;
  logic        [    SEQ_W-1:0]              mimo_seq;
  logic        [    SLOTS-1:0]              mimo_err;

  logic        [ERR_SLOTS-1:0]              dd_valid;
  logic        [    SEQ_W-1:0]              dd_seq;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0] dd_slot;
  sym_t        [ERR_SLOTS-1:0]              dd_err_x;
  sym_t        [ERR_SLOTS-1:0]              dd_err_y;

  gsv_adapt #(
      .P(P)
  ) u_adapt (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_in_sb     (tr_sb),
      .i_in_count  (tr_count),
      .i_in_x      (tr_x),
      .i_in_y      (tr_y),
      .o_in_seq    (mimo_in_seq),
      .o_in_err    (mimo_in_err),
      .i_out_sb    (mimo_sb),
      .i_out_count (mimo_count),
      .i_out_x     (mimo_x),
      .i_out_y     (mimo_y),
      .i_out_seq   (mimo_seq),
      .i_out_err   (mimo_err),
      .i_dd_valid  (dd_valid),
      .i_dd_seq    (dd_seq),
      .i_dd_slot   (dd_slot),
      .i_dd_err_x  (dd_err_x),
      .i_dd_err_y  (dd_err_y),
      .i_bank      (bank),
      .i_ctrl      (adapt_ctrl),
      .o_status    (adapt_status),
      .o_taps      (taps),
      .o_tap_load  (tap_load),
      .o_offset    (tap_offset)
  );

  // Tap read port of the monitors
  logic [MON_TAP_ADDR_W-1:0] mon_tap_raddr;
  tap_t                      mon_tap_rdata;

  gsv_mimo #(
      .P(P)
  ) u_mimo (
      .i_clk     (i_clk),
      .i_rst_n   (dp_rst_n),
      .i_sb      (tr_sb),
      .i_count   (tr_count),
      .i_x       (tr_x),
      .i_y       (tr_y),
      .i_seq     (mimo_in_seq),
      .i_err     (mimo_in_err),
      .i_bank    (bank),
      .i_taps    (taps),
      .i_tap_load(tap_load),
      .i_offset  (tap_offset),
      .i_tap_addr(mon_tap_raddr),
      .o_tap_data(mon_tap_rdata),
      .o_sb      (mimo_sb),
      .o_count   (mimo_count),
      .o_x       (mimo_x),
      .o_y       (mimo_y),
      .o_seq     (mimo_seq),
      .o_err     (mimo_err)
  );

  // ---------------------------------------------------------------------------
  // Frequency estimator and rotator
  // ---------------------------------------------------------------------------
  sb_t                             foe_sb;
  logic [COUNT_W-1:0]              foe_count;
  sym_t [  SLOTS-1:0]              foe_x;
  sym_t [  SLOTS-1:0]              foe_y;
  logic [  SEQ_W-1:0]              foe_seq;
  logic [  SLOTS-1:0]              foe_err;
  logic [  SLOTS-1:0][PHASE_W-1:0] foe_phase;

  gsv_foe #(
      .P(P)
  ) u_foe (
      .i_clk     (i_clk),
      .i_rst_n   (dp_rst_n),
      .i_sb      (mimo_sb),
      .i_count   (mimo_count),
      .i_x       (mimo_x),
      .i_y       (mimo_y),
      .i_seq     (mimo_seq),
      .i_err     (mimo_err),
      .i_thresh  (cpe_status.thresh),
      .i_bank    (bank),
      .i_ctrl    (foe_ctrl),
      .o_status  (foe_status),
      .o_residual(foe_residual),
      .o_sb      (foe_sb),
      .o_count   (foe_count),
      .o_x       (foe_x),
      .o_y       (foe_y),
      .o_seq     (foe_seq),
      .o_err     (foe_err),
      .o_phase   (foe_phase)
  );

  // ---------------------------------------------------------------------------
  // Carrier-phase estimator
  // ---------------------------------------------------------------------------
  sb_t                     cpe_sb;
  logic [COUNT_W-1:0]      cpe_count;
  sym_t [  SLOTS-1:0]      cpe_x;
  sym_t [  SLOTS-1:0]      cpe_y;
  logic [  SLOTS-1:0][1:0] cpe_step_x;
  logic [  SLOTS-1:0][1:0] cpe_step_y;

  gsv_cpe #(
      .P(P)
  ) u_cpe (
      .i_clk     (i_clk),
      .i_rst_n   (dp_rst_n),
      .i_sb      (foe_sb),
      .i_count   (foe_count),
      .i_x       (foe_x),
      .i_y       (foe_y),
      .i_seq     (foe_seq),
      .i_err     (foe_err),
      .i_phase   (foe_phase),
      .i_bank    (bank),
      .i_ctrl    (cpe_ctrl),
      .o_status  (cpe_status),
      .o_sb      (cpe_sb),
      .o_count   (cpe_count),
      .o_x       (cpe_x),
      .o_y       (cpe_y),
      .o_step_x  (cpe_step_x),
      .o_step_y  (cpe_step_y),
      .o_dd_valid(dd_valid),
      .o_dd_seq  (dd_seq),
      .o_dd_slot (dd_slot),
      .o_dd_err_x(dd_err_x),
      .o_dd_err_y(dd_err_y)
  );

  // ---------------------------------------------------------------------------
  // Frame sync
  // ---------------------------------------------------------------------------
  sb_t                           fs_sb;
  logic       [COUNT_W-1:0]      fs_count;
  sym_t       [  SLOTS-1:0]      fs_x;
  sym_t       [  SLOTS-1:0]      fs_y;
  slot_kind_e [  SLOTS-1:0]      fs_kind;
  logic       [  SLOTS-1:0][1:0] fs_ref_x;
  logic       [  SLOTS-1:0][1:0] fs_ref_y;
  logic       [  SLOTS-1:0]      fs_sf_last;
  logic                          fs_step_event;
  logic                          fs_slip_detect;
  logic                          fs_slip_repair;
  logic                          fs_slip_unrepaired;

  gsv_fs #(
      .P(P)
  ) u_fs (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_sb             (cpe_sb),
      .i_count          (cpe_count),
      .i_x              (cpe_x),
      .i_y              (cpe_y),
      .i_step_x         (cpe_step_x),
      .i_step_y         (cpe_step_y),
      .i_bank           (bank),
      .i_ctrl           (fs_ctrl),
      .o_status         (fs_status),
      .o_sb             (fs_sb),
      .o_count          (fs_count),
      .o_x              (fs_x),
      .o_y              (fs_y),
      .o_kind           (fs_kind),
      .o_ref_x          (fs_ref_x),
      .o_ref_y          (fs_ref_y),
      .o_sf_last        (fs_sf_last),
      .o_step_event     (fs_step_event),
      .o_slip_detect    (fs_slip_detect),
      .o_slip_repair    (fs_slip_repair),
      .o_slip_unrepaired(fs_slip_unrepaired)
  );

  // ---------------------------------------------------------------------------
  // Soft demapper and output port
  // ---------------------------------------------------------------------------
  sb_t                                dm_sb;
  logic [COUNT_W-1:0]                 dm_count;
  logic [  SLOTS-1:0][LLR_SLOT_W-1:0] dm_llr;
  logic [  SLOTS-1:0]                 dm_data;
  logic [  SLOTS-1:0]                 dm_sf_last;

  gsv_demap #(
      .P(P)
  ) u_demap (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_sb        (fs_sb),
      .i_count     (fs_count),
      .i_x         (fs_x),
      .i_y         (fs_y),
      .i_kind      (fs_kind),
      .i_sf_last   (fs_sf_last),
      .i_radius_in (cpe_status.radius_in),
      .i_radius_out(cpe_status.radius_out),
      .i_thresh    (cpe_status.thresh),
      .i_inv_var   (mon_status.inv_var),
      .i_bank      (bank),
      .o_sb        (dm_sb),
      .o_count     (dm_count),
      .o_llr       (dm_llr),
      .o_data      (dm_data),
      .o_sf_last   (dm_sf_last)
  );

  assign tail_set   = dm_sb.set;
  assign tail_valid = dm_sb.valid;

  gsv_out #(
      .P(P)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_sb      (dm_sb),
      .i_count   (dm_count),
      .i_llr     (dm_llr),
      .i_data    (dm_data),
      .i_sf_last (dm_sf_last),
      .i_qpsk    (bank[dm_sb.set].qpsk),
      .i_locked  (fs_status.locked),
      .i_ctrl    (out_ctrl),
      .o_drop    (out_drop),
      .o_tvalid  (o_tvalid),
      .i_tready  (i_tready),
      .o_tdata   (o_tdata),
      .o_tuser   (o_tuser),
      .o_tlast   (o_tlast)
  );

  // ---------------------------------------------------------------------------
  // Monitors and snapshot
  // ---------------------------------------------------------------------------
  gsv_mon #(
      .P(P)
  ) u_mon (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_sb             (fs_sb),
      .i_count          (fs_count),
      .i_x              (fs_x),
      .i_y              (fs_y),
      .i_kind           (fs_kind),
      .i_ref_x          (fs_ref_x),
      .i_ref_y          (fs_ref_y),
      .i_radius_in      (cpe_status.radius_in),
      .i_radius_out     (cpe_status.radius_out),
      .i_bank           (bank),
      .i_mimo_sb        (mimo_sb),
      .i_mimo_count     (mimo_count),
      .i_mimo_x         (mimo_x),
      .i_mimo_y         (mimo_y),
      .i_cpe_sb         (cpe_sb),
      .i_cpe_count      (cpe_count),
      .i_cpe_x          (cpe_x),
      .i_cpe_y          (cpe_y),
      .i_step_event     (fs_step_event),
      .i_slip_detect    (fs_slip_detect),
      .i_slip_repair    (fs_slip_repair),
      .i_slip_unrepaired(fs_slip_unrepaired),
      .i_sing           (adapt_status.sing_event),
      .i_hdr_lost       (fs_status.hdr_lost),
      .i_drop           (out_drop),
      .i_nco_freq       (foe_status.freq),
      .o_tap_raddr      (mon_tap_raddr),
      .i_tap_rdata      (mon_tap_rdata),
      .i_ctrl           (mon_ctrl),
      .o_status         (mon_status),
      .i_snap_req       (snap_req),
      .i_snap_addr      (snap_addr),
      .o_snap_ack       (snap_ack),
      .o_snap_err       (snap_err),
      .o_snap_rdata     (snap_rdata)
  );

endmodule
