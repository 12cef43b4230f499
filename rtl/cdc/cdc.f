gsv_cdc_pkg.sv
gsv_cdc_sine_pkg.sv
gsv_cdc_rrc_pkg.sv
gsv_cdc_fft_pkg.sv
gsv_cdc_buffer.sv
gsv_cdc_delay.sv
gsv_cdc_cmul.sv
gsv_cdc_sdf.sv
gsv_cdc_twiddle_group.sv
gsv_cdc_twiddle.sv
gsv_cdc_temporal.sv
gsv_cdc_spatial_stage.sv
gsv_cdc_spatial.sv
gsv_cdc_fft.sv
gsv_cdc_framer.sv
gsv_cdc_deframer.sv
gsv_cdc_coef_lookup.sv
gsv_cdc_coef.sv
gsv_cdc_scan.sv
gsv_cdc.sv
