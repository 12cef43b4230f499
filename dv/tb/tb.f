tb_watchdog.sv
tb_apb_bfm.sv
tb_adc_bfm.sv
tb_axis_sink.sv
tb_set_check.sv
tb_stream_probe.sv
tb_tr_input_probe.sv
tb_freq_window.sv
tb_mode_probe.sv
tb_probe_bind.sv
tb_top.sv
