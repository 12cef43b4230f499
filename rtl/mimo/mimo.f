gsv_mimo_pkg.sv
gsv_adapt_rom_pkg.sv
gsv_mimo_fir.sv
gsv_mimo_out.sv
gsv_mimo_slice.sv
gsv_mimo.sv
gsv_adapt_error.sv
gsv_adapt_grad_taps.sv
gsv_adapt_grad.sv
gsv_adapt_center.sv
gsv_adapt_sing.sv
gsv_adapt_xcorr.sv
gsv_adapt_power.sv
gsv_adapt_recover.sv
gsv_adapt_level.sv
gsv_adapt_update.sv
gsv_adapt.sv
