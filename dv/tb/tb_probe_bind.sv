// =============================================================================
// tb_probe_bind.sv : stream probes on the unit outputs of gsv_top
// =============================================================================

bind gsv_top tb_stream_probe #(
    .NAME   ("tr"),
    .COUNT_W($bits(tr_count)),
    .WIDTH  ($bits(tr_x))
) u_probe_tr (
    .i_clk  (i_clk),
    .i_valid(tr_sb.valid),
    .i_count(tr_count),
    .i_x    (tr_x),
    .i_y    (tr_y)
);

bind gsv_top tb_stream_probe #(
    .NAME   ("mimo"),
    .COUNT_W($bits(mimo_count)),
    .WIDTH  ($bits(mimo_x))
) u_probe_mimo (
    .i_clk  (i_clk),
    .i_valid(mimo_sb.valid),
    .i_count(mimo_count),
    .i_x    (mimo_x),
    .i_y    (mimo_y)
);

bind gsv_top tb_stream_probe #(
    .NAME   ("foe"),
    .COUNT_W($bits(foe_count)),
    .WIDTH  ($bits(foe_x))
) u_probe_foe (
    .i_clk  (i_clk),
    .i_valid(foe_sb.valid),
    .i_count(foe_count),
    .i_x    (foe_x),
    .i_y    (foe_y)
);

bind gsv_top tb_stream_probe #(
    .NAME   ("cpe"),
    .COUNT_W($bits(cpe_count)),
    .WIDTH  ($bits(cpe_x))
) u_probe_cpe (
    .i_clk  (i_clk),
    .i_valid(cpe_sb.valid),
    .i_count(cpe_count),
    .i_x    (cpe_x),
    .i_y    (cpe_y)
);

bind gsv_top tb_stream_probe #(
    .NAME   ("fs"),
    .COUNT_W($bits(fs_count)),
    .WIDTH  ($bits(fs_x))
) u_probe_fs (
    .i_clk  (i_clk),
    .i_valid(fs_sb.valid),
    .i_count(fs_count),
    .i_x    (fs_x),
    .i_y    (fs_y)
);

bind gsv_top tb_mode_probe u_probe_mode (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ctrl (adapt_ctrl)
);

bind gsv_top tb_tr_input_probe #(
    .P(P)
) u_probe_tr_input (
    .i_clk   (i_clk),
    .i_rst_n (dp_rst_n),
    .i_sb    (cdc_sb),
    .i_x     (cdc_x),
    .i_y     (cdc_y),
    .i_ctrl  (tr_ctrl),
    .i_status(tr_status)
);

bind gsv_top tb_freq_window #(
    .P(P)
) u_freq_window (
    .i_clk  (i_clk),
    .i_rst_n(dp_rst_n),
    .i_sb   (cdc_sb),
    .i_ctrl (tr_ctrl)
);
