tb_gsv_adapt.sv
