gsv_cover.sv
