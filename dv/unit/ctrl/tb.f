-F ../../../rtl/fe/fe.f
../../../rtl/cdc/gsv_cdc_pkg.sv
../../../rtl/tr/gsv_tr_pkg.sv
../../../rtl/mimo/gsv_mimo_pkg.sv
../../../rtl/carrier/gsv_carrier_pkg.sv
../../../rtl/back/gsv_back_pkg.sv
-F ../../../rtl/ctrl/ctrl.f
../../tb/tb_apb_bfm.sv
tb_ctrl.sv
