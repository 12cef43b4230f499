tb_gsv_adapt_xcorr.sv
