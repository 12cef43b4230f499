tb_foe.sv
tb_cpe.sv
tb_tags.sv
