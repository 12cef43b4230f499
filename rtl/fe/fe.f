gsv_fe_pkg.sv
gsv_fe_fir_pkg.sv
gsv_fe_stage_pkg.sv
gsv_fe_skew.sv
gsv_fe_dc.sv
gsv_fe_gsop.sv
gsv_fe_agc.sv
gsv_fe_power.sv
gsv_fe.sv
