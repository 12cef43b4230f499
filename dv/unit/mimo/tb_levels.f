tb_gsv_adapt_levels.sv
