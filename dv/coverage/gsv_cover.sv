// =============================================================================
// gsv_cover.sv : cover points of the test plan
// =============================================================================

// -----------------------------------------------------------------------------
// Front end
// -----------------------------------------------------------------------------
module gsv_cover_fe_gsop (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_r_high,
    input logic i_r_low,
    input logic i_g_high,
    input logic i_g_zero
);
  c_fe_rho_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_r_high);
  c_fe_rho_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_r_low);
  c_fe_gain_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_g_high);
  c_fe_gain_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_g_zero);
endmodule

module gsv_cover_fe_agc (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_a_high
);
  c_fe_agc_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_a_high);
endmodule

module gsv_cover_fe_power (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_power_full,
    input logic i_acc_full
);
  c_fe_power_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_power_full);
  c_fe_power_acc_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_full);
endmodule

bind gsv_fe_gsop gsv_cover_fe_gsop u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_r_high(r_r == R_MAX),
    .i_r_low(r_r == R_MIN),
    .i_g_high(g_r == G_MAX),
    .i_g_zero(g_r == '0)
);

bind gsv_fe_agc gsv_cover_fe_agc u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_a_high(a_r == A_MAX)
);

bind gsv_fe_power gsv_cover_fe_power u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_power_full(&power_r),
    .i_acc_full  (&acc_r)
);

// -----------------------------------------------------------------------------
// Timing recovery
// -----------------------------------------------------------------------------
module gsv_cover_tr_lock (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked
);
  c_tr_lock_gained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_locked));
  c_tr_lock_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_locked));
endmodule

module gsv_cover_tr_elastic (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_short_beat,
    input logic i_long_beat
);
  c_tr_short_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_short_beat);
  c_tr_long_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_long_beat);
endmodule

bind gsv_tr_lock gsv_cover_tr_lock u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_locked(o_locked)
);

bind gsv_tr_elastic gsv_cover_tr_elastic u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_short_beat(o_valid && int'(o_count) == P - 1),
    .i_long_beat (o_valid && int'(o_count) == P + 1)
);

// -----------------------------------------------------------------------------
// MIMO adaptation
// -----------------------------------------------------------------------------
module gsv_cover_adapt_update (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_older,
    input logic i_newer,
    input logic i_rebuilt,
    input logic i_reinit,
    input logic i_mode_change
);
  c_adapt_center_older :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_older);
  c_adapt_center_newer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_newer);
  c_adapt_rebuild :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rebuilt);
  c_adapt_reinit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reinit);
  c_adapt_mode_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mode_change);
endmodule

bind gsv_adapt_update gsv_cover_adapt_update u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_older      (finish && move_older),
    .i_newer      (finish && move_newer),
    .i_rebuilt    (finish && rebuild),
    .i_reinit     (i_reinit),
    .i_mode_change(o_mode_change)
);

// -----------------------------------------------------------------------------
// Dispersion compensator
// -----------------------------------------------------------------------------
module gsv_cover_cdc_coef (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done
);
  c_cdc_bank_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done);
endmodule

module gsv_cover_cdc_scan (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done
);
  c_cdc_scan_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done);
endmodule

bind gsv_cdc_coef gsv_cover_cdc_coef u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_done (o_gen_done)
);

bind gsv_cdc_scan gsv_cover_cdc_scan u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_done (o_done)
);

// -----------------------------------------------------------------------------
// Frame sync and carrier phase
// -----------------------------------------------------------------------------
module gsv_cover_fs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,
    input logic i_repaired,
    input logic i_stepped
);
  c_fs_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_locked));
  c_fs_slip_repair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_repaired);
  c_fs_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stepped);
endmodule

bind gsv_fs gsv_cover_fs u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_locked  (o_status.locked),
    .i_repaired(o_slip_repair),
    .i_stepped (o_step_event)
);

module gsv_cover_cpe_tracker (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_collapse
);
  c_cpe_collapse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_collapse));
  c_cpe_recover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_collapse));
endmodule

bind gsv_cpe_tracker gsv_cover_cpe_tracker u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_collapse(o_status.collapse)
);

// -----------------------------------------------------------------------------
// Sequencer
// -----------------------------------------------------------------------------
module gsv_cover_ctrl_seq
  import gsv_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input seq_state_e i_state
);
  c_seq_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == SEQ_LOCKED);
  c_seq_los :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == SEQ_LOS);
  c_seq_los_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_state == SEQ_LOS ##1 i_state == SEQ_SCAN);
endmodule

bind gsv_ctrl_seq gsv_cover_ctrl_seq u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_state(state_r)
);
