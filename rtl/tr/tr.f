gsv_tr_pkg.sv
gsv_tr_warp_pkg.sv
gsv_tr_nco.sv
gsv_tr_farrow_mu.sv
gsv_tr_farrow_component.sv
gsv_tr_farrow.sv
gsv_tr_ted_front.sv
gsv_tr_ted_diag.sv
gsv_tr_ted_cross.sv
gsv_tr_ted_det.sv
gsv_tr_ted.sv
gsv_tr_lock.sv
gsv_tr_freq.sv
gsv_tr_jump.sv
gsv_tr_loop.sv
gsv_tr_elastic.sv
gsv_tr.sv
