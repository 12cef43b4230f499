tb_foe.sv
tb_cpe.sv
