// =============================================================================
// tb_ctrl_known.sv : every control output known after reset
// =============================================================================

bind gsv_ctrl tb_known #(
    .NAME ("o_prdata"),
    .WIDTH($bits(o_prdata))
) u_known_prdata (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_prdata)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_pready"),
    .WIDTH($bits(o_pready))
) u_known_pready (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_pready)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_pslverr"),
    .WIDTH($bits(o_pslverr))
) u_known_pslverr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_pslverr)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_irq"),
    .WIDTH($bits(o_irq))
) u_known_irq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_irq)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_dp_rst_n"),
    .WIDTH($bits(o_dp_rst_n))
) u_known_dp_rst_n (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_dp_rst_n)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_bank"),
    .WIDTH($bits(o_bank))
) u_known_bank (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_bank)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_in_blk_start"),
    .WIDTH($bits(o_in_blk_start))
) u_known_in_blk_start (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_in_blk_start)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_in_set"),
    .WIDTH($bits(o_in_set))
) u_known_in_set (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_in_set)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_fe_ctrl"),
    .WIDTH($bits(o_fe_ctrl))
) u_known_fe_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_fe_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_cdc_ctrl"),
    .WIDTH($bits(o_cdc_ctrl))
) u_known_cdc_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_cdc_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_scan_raddr"),
    .WIDTH($bits(o_scan_raddr))
) u_known_scan_raddr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_scan_raddr)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_tr_ctrl"),
    .WIDTH($bits(o_tr_ctrl))
) u_known_tr_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_tr_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_adapt_ctrl"),
    .WIDTH($bits(o_adapt_ctrl))
) u_known_adapt_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_adapt_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_foe_ctrl"),
    .WIDTH($bits(o_foe_ctrl))
) u_known_foe_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_foe_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_cpe_ctrl"),
    .WIDTH($bits(o_cpe_ctrl))
) u_known_cpe_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_cpe_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_fs_ctrl"),
    .WIDTH($bits(o_fs_ctrl))
) u_known_fs_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_fs_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_out_ctrl"),
    .WIDTH($bits(o_out_ctrl))
) u_known_out_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_out_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_mon_ctrl"),
    .WIDTH($bits(o_mon_ctrl))
) u_known_mon_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_mon_ctrl)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_snap_req"),
    .WIDTH($bits(o_snap_req))
) u_known_snap_req (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_snap_req)
);

bind gsv_ctrl tb_known #(
    .NAME ("o_snap_addr"),
    .WIDTH($bits(o_snap_addr))
) u_known_snap_addr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_value(o_snap_addr)
);
