tb_demap.sv
tb_out.sv
tb_fs.sv
