tb_tr_elastic.sv
tb_tr.sv
tb_tr_ted.sv
