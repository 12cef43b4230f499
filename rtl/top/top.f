gsv_top.sv
