tb_gsv_adapt_update.sv
