tb_gsv_mimo.sv
