gsv_carrier_pkg.sv
gsv_carrier_rom_pkg.sv
gsv_carrier_sincos.sv
gsv_carrier_delay.sv
gsv_carrier_rotate.sv
gsv_foe_nco.sv
gsv_foe_est.sv
gsv_foe.sv
gsv_cpe_window.sv
gsv_cpe_unwrap.sv
gsv_cpe_joint.sv
gsv_cpe_refine.sv
gsv_cpe_pol.sv
gsv_cpe_align.sv
gsv_cpe_dd.sv
gsv_cpe_tracker.sv
gsv_cpe.sv
